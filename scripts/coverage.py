#!/usr/bin/env python3
# Usage: coverage.py <merged coverage.dat> <annotate dir> <rtl file list> <waivers>
import os
import re
import sys
from collections import defaultdict

UNITS = ["pv_port", "pv_msk", "pv_que", "pv_wdp", "pv_rdp", "pv_sch", "pv_bnk", "pv_act",
         "pv_bst", "pv_phy", "pv_pwr", "pv_reg", "common"]
ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
LINE_TARGET = 90.0        # lines and branches of the whole RTL, from the requirements
UNIT_LINE_TARGET = 95.0   # lines of each unit

dat_path, annotate_dir, file_list, waiver_path = sys.argv[1:5]
errors = []


def unit_of(path):
    if path.startswith("rtl/common/"):
        return "common"
    match = re.match(r"rtl/(pv_[a-z]+)(_\w+)?\.v$", path)
    return match.group(1) if match and match.group(1) in UNITS else None


def spans(text):
    for part in text.split(","):
        low, _, high = part.partition("-")
        yield from range(int(low), int(high or low) + 1)


def groups(numbers):
    runs = []
    for number in sorted(numbers):
        if runs and number == runs[-1][1] + 1:
            runs[-1][1] = number
        else:
            runs.append([number, number])
    return runs


# RTL FILES
rtl_files = []
for line in open(file_list):
    line = line.strip()
    if line and not line.startswith("+"):
        rtl_files.append(os.path.normpath(line))

# WAIVERS: "line <file> <first>[-<last>] <reason>", "bin <covergroup bin> <reason>" or
# "file <file> <reason>" for a file without statements
waived_lines = defaultdict(dict)
line_waivers = []
waived_bins = {}
waived_files = {}
for number, line in enumerate(open(waiver_path), 1):
    fields = line.split(None, 3)
    if not fields or line.startswith("#"):
        continue
    if fields[0] == "line" and len(fields) == 4:
        for source_line in spans(fields[2]):
            waived_lines[fields[1]][source_line] = fields[3].strip()
        line_waivers.append((number, fields[1], list(spans(fields[2]))))
    elif fields[0] in ("bin", "file") and len(fields) >= 3:
        (waived_bins if fields[0] == "bin" else waived_files)[fields[1]] = line.split(None, 2)[2].strip()
    else:
        errors.append(f"{waiver_path}:{number} not understood")

# COVERAGE POINTS, MERGED OVER INSTANCES
points = defaultdict(int)
for number, line in enumerate(open(dat_path, encoding="latin-1"), 1):
    if number == 1 and line.startswith("# SystemC::Coverage"):
        continue
    match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
    if not match:
        errors.append(f"{dat_path}:{number} not parsed")
        continue
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
    kind = fields.get("t")
    if kind in ("line", "branch"):
        key = (kind, os.path.normpath(fields["f"]), fields["l"], fields["n"], fields["o"],
               fields.get("S", fields["l"]))
    elif kind == "covergroup":
        key = (kind, fields["h"], fields.get("bin_type", ""))
    elif kind in ("toggle", "expr", "fsm_state", "fsm_arc", "user"):
        continue
    else:
        errors.append(f"{dat_path}:{number} has point type {kind}")
        continue
    points[key] = max(points[key], int(match.group(2)))

line_hit = defaultdict(dict)      # file, line: every point spanning it hit
arm_total = defaultdict(int)
arm_hit = defaultdict(int)
bins = {}
for key, count in points.items():
    if key[0] == "covergroup":
        if key[2] != "ignore":
            bins[key[1]] = count
        continue
    kind, path, first, column, comment, span = key
    for source_line in spans(span):
        line_hit[path][source_line] = line_hit[path].get(source_line, True) and count > 0
    if comment in ARMS and int(first) not in waived_lines[path]:
        arm_total[path] += 1
        arm_hit[path] += count > 0

# STALE LINE WAIVERS
# Waivers name line numbers, so an edit above a waived line moves it out from under its waiver.
# A waiver must therefore cover at least one line that has a coverage point and is not hit.
for number, path, lines in line_waivers:
    if path not in rtl_files:
        errors.append(f"{waiver_path}:{number} waives lines of {path}, which is not in the RTL")
    elif not any(n in line_hit[path] and not line_hit[path][n] for n in lines):
        errors.append(f"{waiver_path}:{number} waives no uncovered line of {path}, so it has gone stale")

# PER-UNIT TABLE
table = {unit: [0, 0, 0, 0] for unit in UNITS}
uncovered = {}
for path in rtl_files:
    if path in waived_files:
        if line_hit.get(path):
            errors.append(f"{path} is waived as a file without statements but has coverage points")
        continue
    if not line_hit.get(path):
        errors.append(f"{path} has no coverage points")
    if unit_of(path) is None:
        errors.append(f"{path} belongs to no unit")
        continue
    annotated = os.path.join(annotate_dir, os.path.basename(path))
    if not os.path.exists(annotated):
        errors.append(f"{annotated} is missing")
        source = []
    else:
        source = open(annotated, encoding="latin-1").read().split("\n")[1:]
    missed = [n for n, hit in line_hit[path].items() if not hit and n not in waived_lines[path]]
    uncovered[path] = (groups(missed), source)
    counted = [n for n in line_hit[path] if n not in waived_lines[path]]
    row = table[unit_of(path)]
    row[0] += len(counted) - len(missed)
    row[1] += len(counted)
    row[2] += arm_hit[path]
    row[3] += arm_total[path]


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


failures = []
print("RTL COVERAGE")
print(f"{'unit':10} {'lines':>14} {'%':>6} {'branches':>14} {'%':>6}")
total = [0, 0, 0, 0]
for unit in UNITS:
    row = table[unit]
    if row[1] == 0:
        errors.append(f"unit {unit} has no coverage points")
    total = [a + b for a, b in zip(total, row)]
    print(f"{unit:10} {row[0]:>6} / {row[1]:<5} {percent(row[0], row[1]):6.1f} "
          f"{row[2]:>6} / {row[3]:<5} {percent(row[2], row[3]):6.1f}")
    if percent(row[0], row[1]) < UNIT_LINE_TARGET:
        failures.append(f"{unit} lines below {UNIT_LINE_TARGET:.0f}%")
print(f"{'total':10} {total[0]:>6} / {total[1]:<5} {percent(total[0], total[1]):6.1f} "
      f"{total[2]:>6} / {total[3]:<5} {percent(total[2], total[3]):6.1f}")
if percent(total[0], total[1]) < LINE_TARGET or percent(total[2], total[3]) < LINE_TARGET:
    failures.append(f"lines or branches of the RTL below {LINE_TARGET:.0f}%")

print("\nUNCOVERED LINES")
for path in rtl_files:
    runs, source = uncovered.get(path, ([], []))
    for first, last in runs:
        text = source[first - 1].strip() if first <= len(source) else ""
        text = re.sub(r"^[%~ ]?\d+\s*", "", text)
        where = f"{first}" if first == last else f"{first}-{last}"
        print(f"{path}:{where}  {text[:70]}")

print("\nWAIVED FILES AND LINES")
for path, reason in waived_files.items():
    print(f"{path}  {reason}")
for path, lines in waived_lines.items():
    for first, last in groups(lines):
        print(f"{path}:{first}-{last}  {lines[first]}")

print("\nCOVER BINS")
if not bins:
    errors.append("no covergroup bins")
for name in sorted(bins):
    state = "hit" if bins[name] else "waived" if name in waived_bins else "MISSED"
    reason = f"  {waived_bins[name]}" if state == "waived" else ""
    print(f"{state:7} {bins[name]:>9}  {name}{reason}")
    if state == "MISSED":
        failures.append(f"bin {name} missed")
for name in waived_bins:
    if name not in bins:
        errors.append(f"waived bin {name} does not exist")
print(f"{sum(1 for c in bins.values() if c)} of {len(bins)} bins hit")

for error in errors:
    print(f"ERROR {error}")
for failure in failures:
    print(f"MISSED {failure}")
print("coverage " + ("FAIL" if errors or failures else "PASS"))
sys.exit(1 if errors or failures else 0)
