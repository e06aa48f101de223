#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table and runs them against their tests."""
import argparse
import collections
import concurrent.futures
import csv
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
import time

FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "status", "proof", "note"]
STATUSES = ("test", "waived", "proof")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    ("<=", "<"),
    (">=", ">"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("+ 1'b1", "- 1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|busy|stall|hold|grant|done|full|empty)\b|_valid|_ready|_q\s*<=.*\?")
SKIP = re.compile(r"^\s*(//|`|localparam|parameter|input|output|wire\s+\[|reg\s+\[|module|endmodule|end|begin|else\s*$)")


NBA = re.compile(r"^(\s*[\w\[\]\.:+*\- ]+?<=)(.*)$")


def mutate(text):
    """Returns the mutated line, or None. The target of a nonblocking assignment is left alone."""
    match = NBA.match(text)
    head, body = (match.group(1), match.group(2)) if match else ("", text)
    for old, new in OPERATORS:
        if old in body:
            return head + body.replace(old, new, 1)
    return None


def candidates(path):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            body = text.split("//")[0]
            if SKIP.match(text) or ("=" not in body and "?" not in body):
                continue
            if mutate(body) is None:
                continue
            kind = "control" if CONTROL.search(body) else "data"
            rows.append((path, number, kind))
    return rows


def shuf(items, seed):
    """Draws with the shuf command, fed a byte stream made from the seed so the draw repeats."""
    stream = b"".join(hashlib.sha256(f"{seed}:{n}".encode()).digest() for n in range(32768))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        proc = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    return [line for line in proc.stdout.splitlines() if line]


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))


def row_problem(row):
    """Names what is wrong with a table row that cannot be run, or returns None."""
    if None in row or any(row.get(field) is None for field in FIELDS):
        return "wrong number of fields"
    if not row["id"].isdigit() or not row["line"].isdigit():
        return "id or line is not a number"
    if row["status"] not in STATUSES:
        return "status is not test, waived or proof"
    if row["status"] == "proof":
        if not row["proof"].startswith("-C dv/formal/"):
            return "a proof row names no make target under dv/formal"
    elif not re.fullmatch(r"(unit|top)_\w+", row["test"]):
        return "test is neither unit_<bench>_<test> nor top_<test>_s<seed>"
    return None


def write_table(path, rows):
    with open(path, "w") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    units = dict(item.split("=", 1) for item in args.unit)
    pool = {"control": [], "data": []}
    for unit, test in units.items():
        files = sorted(f for f in os.listdir("rtl") if re.fullmatch(rf"pv_{unit}(_\w+)?\.v", f))
        for name in files:
            for path, number, kind in candidates(os.path.join("rtl", name)):
                if (path, str(number)) not in taken:
                    pool[kind].append(f"{unit}\t{path}\t{number}")
    half = args.count // 2
    picks = [("control", p) for p in shuf(pool["control"], args.seed)[:half]]
    picks += [("data", p) for p in shuf(pool["data"], args.seed)[: args.count - half]]
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for kind, pick in picks:
        unit, path, number = pick.split("\t")
        with open(path) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        mutated = mutate(text.split("//")[0]).rstrip()
        rows.append({
            "id": str(next_id), "unit": unit, "file": path, "line": number, "kind": kind,
            "old": text.strip(), "new": mutated.strip(), "test": units[unit], "status": "test",
            "proof": "", "note": "",
        })
        next_id += 1
    write_table(args.table, rows)
    print(f"{len(picks)} rows added to {args.table}")


# SCHEMA OF A BENCH
# Every row of one bench goes into a single copy of the RTL. The changed expression of each row is
# replaced by ((pv_mutant_pkg::active == id) ? (mutated) : (original)), and the test picks its row
# with +MUTANT=id, so each bench is built once for all of its rows. The expression is the smallest
# one around the changed tokens that is delimited on both sides, which keeps the operator
# precedence and the widths of the original, because both arms of ?: take the width of the context.

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<comment>//[^\n]*|/\*.*?\*/)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>(?:\d[\d_]*)?'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|\d[\d_]*)
  | (?P<name>[A-Za-z_][\w$]*|\$[A-Za-z_]\w*|`[A-Za-z_]\w*)
  | (?P<op>===|!==|<<<|>>>|<=|>=|==|!=|&&|\|\||<<|>>|\+:|-:|\*\*|~&|~\||~\^|\^~|::|.)
""", re.X | re.S)

KEYWORDS = {"begin", "end", "else", "if", "case", "casez", "endcase", "assign", "wire", "reg", "for",
            "while", "default", "always", "initial", "return", "integer", "genvar", "generate",
            "endgenerate", "localparam", "parameter", "function", "endfunction", "module", "endmodule"}
STOPS = {",", ";", "?", ":", "=", "+:", "-:", "@", "#"}
LVALUE = re.compile(r"[A-Za-z_][\w$]*|[\[\]{}.,:]|\+:|-:|[-+*]|\d[\d_]*")
STATEMENT_START = {";", "begin", "end", "else", "default", ":", ")"}

PACKAGE = """package pv_mutant_pkg;
  function automatic int unsigned chosen();
    int unsigned value;
    if (!$value$plusargs("MUTANT=%d", value)) value = 0;
    return value;
  endfunction
  int unsigned active = chosen();
endpackage
"""


def tokens(text):
    """Significant tokens of a text as (text, start, end)."""
    found = []
    for match in TOKEN.finditer(text):
        if match.lastgroup not in ("space", "comment"):
            found.append((match.group(), match.start(), match.end()))
    return found


def is_nba(toks, index):
    """A '<=' at depth zero is a nonblocking assignment when only an lvalue stands between it and
    the start of its statement."""
    depth = 0
    for back in range(index - 1, -1, -1):
        text = toks[back][0]
        if text in (")", "]", "}"):
            if text == ")" and depth == 0:
                return True
            depth += 1
        elif text in ("(", "[", "{"):
            if depth == 0:
                return False
            depth -= 1
        elif depth == 0 and (text in STATEMENT_START or text in KEYWORDS):
            return True
        elif depth == 0 and not LVALUE.fullmatch(text):
            return False
    return False


def is_stop(toks, index, leftward):
    text = toks[index][0]
    if text in STOPS or text in KEYWORDS:
        return True
    return leftward and text == "<=" and is_nba(toks, index)


def widen(toks, edge, step):
    """Moves a token index outward (step -1 or +1) up to the first delimiter at depth zero."""
    inward, outward = ((")", "]", "}"), ("(", "[", "{")) if step < 0 else (("(", "[", "{"), (")", "]", "}"))
    depth = 0
    while 0 <= edge + step < len(toks):
        text = toks[edge + step][0]
        if text in inward:
            depth += 1
        elif text in outward:
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and is_stop(toks, edge + step, step < 0):
            break
        edge += step
    return edge


def expression_span(toks, first, last):
    """Widens the token range [first, last] to the smallest delimited expression around it."""
    return widen(toks, first, -1), widen(toks, last, 1)


def find_line(lines, row):
    """Index of the row's line, also when it has moved; None when it is gone or not unique."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    found = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    return found[0] if len(found) == 1 else None


def constant_context(text, line_text):
    """Generate loops and parameters are elaborated once, so a runtime choice cannot reach them."""
    loop = re.match(r"\s*for\s*\(\s*(\w+)", line_text)
    if loop and re.search(rf"\bgenvar\b[^;]*\b{loop.group(1)}\b", text):
        return True
    return bool(re.match(r"\s*(localparam|parameter)\b", line_text))


def schema_edit(text, row):
    """Returns (start, end, replacement) in text for one row, or a reason why it cannot go in."""
    lines = text.splitlines(keepends=True)
    index = find_line(lines, row)
    if index is None:
        return "line no longer matches the table"
    if constant_context(text, lines[index]):
        return "constant context"
    line_start = sum(len(line) for line in lines[:index])
    old_toks = tokens(row["old"])
    new_toks = tokens(row["new"])
    prefix = 0
    while prefix < min(len(old_toks), len(new_toks)) and old_toks[prefix][0] == new_toks[prefix][0]:
        prefix += 1
    suffix = 0
    while (suffix < min(len(old_toks), len(new_toks)) - prefix
           and old_toks[-1 - suffix][0] == new_toks[-1 - suffix][0]):
        suffix += 1
    if prefix == len(old_toks) and prefix == len(new_toks):
        return "old and new are the same"

    # The line's tokens in the file
    file_toks = tokens(text)
    line_end = line_start + len(lines[index])
    on_line = [n for n, tok in enumerate(file_toks) if line_start <= tok[1] < line_end]
    if [file_toks[n][0] for n in on_line] != [tok[0] for tok in old_toks]:
        return "line does not tokenize as the table's old text"
    first = on_line[0] + prefix
    last = on_line[0] + len(old_toks) - suffix - 1
    if last < first:
        # Pure insertion: the expression around the insertion point
        first, last = expression_span(file_toks, first - 1, first - 1)
        if first > last:
            return "no expression around the change"
    else:
        first, last = expression_span(file_toks, first, last)
    start, end = file_toks[first][1], file_toks[last][2]

    # The mutated expression: the original with the changed tokens replaced
    old_lo = on_line[0] + prefix
    old_hi = on_line[0] + len(old_toks) - suffix
    if old_hi > old_lo:
        cut_lo, cut_hi = file_toks[old_lo][1], file_toks[old_hi - 1][2]
    else:
        cut_lo = cut_hi = file_toks[old_lo][1] if old_lo < len(file_toks) else end
    new_lo = prefix
    new_hi = len(new_toks) - suffix
    inserted = row["new"][new_toks[new_lo][1]:new_toks[new_hi - 1][2]] if new_hi > new_lo else ""
    if not (start <= cut_lo <= cut_hi <= end):
        return "change reaches past its expression"
    original = text[start:end]
    mutated = text[start:cut_lo] + (" " + inserted + " " if inserted else " ") + text[cut_hi:end]
    replacement = f"((pv_mutant_pkg::active == {row['id']}) ? ({mutated.strip()}) : ({original}))"
    return start, end, replacement


def write_schema(work, entries):
    """Puts every (row, edit) pair into the copy at work, and the package that picks the row."""
    by_file = collections.defaultdict(list)
    for row, edit in entries:
        by_file[row["file"]].append(edit)
    for name, edits in by_file.items():
        path = os.path.join(work, name)
        with open(path) as handle:
            text = handle.read()
        for start, end, replacement in sorted(edits, key=lambda edit: -edit[0]):
            text = text[:start] + replacement + text[end:]
        with open(path, "w") as handle:
            handle.write(text)

    # The choice is a package variable, read from the plusarg before time zero
    with open(os.path.join(work, "rtl", "pv_mutant_pkg.sv"), "w") as handle:
        handle.write(PACKAGE)
    for filelist in ("rtl/pv_common.f", "rtl/pv_top.f"):
        path = os.path.join(work, filelist)
        with open(path) as handle:
            lines = handle.readlines()
        at = next((n for n, line in enumerate(lines) if not line.startswith("+")), len(lines))
        lines.insert(at, "rtl/pv_mutant_pkg.sv\n")
        with open(path, "w") as handle:
            handle.writelines(lines)


# RUNS

def bench_of(row):
    return "top" if row["test"].startswith("top_") else row["test"].split("_")[1]


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))


def apply(row, root):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = find_line(lines, row)
    if index is None:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def verdict_of(output, row):
    if "MUTANT-BUILD-ERROR" in output:
        return "FAIL", "does not build"
    if "MUTANT-TIMEOUT" in output:
        return "FAIL", "test ran out of wall-clock time, which is not a kill"
    if re.search(r"^FAIL (unit|top)_", output, re.M):
        return "PASS", "killed"
    if re.search(r"^PASS (unit|top)_", output, re.M):
        if row["status"] == "waived":
            return "PASS", "survived, waived in the table"
        return "FAIL", "survived"
    return "FAIL", "test did not run"


def record(args, row, verdict, detail, output=""):
    log = os.path.join(args.results, f"mutant_{row['id']}.log")
    if output:
        with open(log + ".out", "w") as handle:
            handle.write(output)
    with open(log, "w") as handle:
        handle.write(f"mutant {row['id']} {row['file']}:{row['line']} {detail}\n{verdict}\n")
    return row["id"], verdict, detail


def make(work, target, args, extra=(), env=None):
    command = ["make", "-C", work, "BUILD=build", "RESULTS=build/results", f"JOBS={args.build_jobs}", *extra, target]
    proc = subprocess.run(command, capture_output=True, text=True, env=env)
    return proc.stdout + proc.stderr


def cache_env(args, work):
    # Copies share one object cache. Paths under a copy are hashed as relative ones, so an
    # unchanged generated file hits whatever folder its copy was built in.
    return dict(os.environ, CCACHE_DIR=args.cache, CCACHE_BASEDIR=work, CCACHE_NOHASHDIR="true")


def run_test(work, row, args, env, extra):
    output = make(work, f"mutant-test-{row['test']}", args, extra, env)
    test_log = os.path.join(work, "build", "mutant_test.log")
    if os.path.exists(test_log):
        with open(test_log) as handle:
            output += "".join(handle.readlines()[-40:])
    return output


def run_bench(bench, entries, args):
    """Builds one schema copy for the (row, edit) pairs of a bench and runs each row's test in it."""
    work = os.path.abspath(os.path.join(args.build, f"schema_{bench}"))
    copy_tree(work)
    write_schema(work, entries)
    rows = [row for row, _ in entries]
    env = cache_env(args, work)
    target = "tb-build" if bench == "top" else f"unit-build.{bench}"
    build = make(work, target, args, env=env)
    built = os.path.exists(os.path.join(work, "build", "tb", "obj", "Vtb_top") if bench == "top"
                           else os.path.join(work, "build", "unit", bench, f"Vtb_{bench}"))
    # Each test first runs with no row chosen, where the copy must behave as the product
    controls = {}
    if built:
        for test in sorted({row["test"] for row in rows}):
            output = run_test(work, {"test": test}, args, env, ["MUTANT_ARGS=+MUTANT=0"])
            controls[test] = (re.search(r"^PASS (unit|top)_", output, re.M) is not None, output)
    results = []
    for row in rows:
        if not built:
            results.append(record(args, row, "FAIL", f"schema copy of the {bench} bench does not build", build))
        elif not controls[row["test"]][0]:
            results.append(record(args, row, "FAIL", "test fails in the schema copy with no row chosen",
                                  controls[row["test"]][1]))
        else:
            output = run_test(work, row, args, env, [f"MUTANT_ARGS=+MUTANT={row['id']}"])
            results.append(record(args, row, *verdict_of(output, row), output))
    if not args.keep:
        shutil.rmtree(work, ignore_errors=True)
    return results


def run_copy(row, args, reason):
    """A row that cannot go into a schema gets a copy of its own, compiled at -O0."""
    work = os.path.abspath(os.path.join(args.build, f"m{row['id']}"))
    copy_tree(work)
    if not apply(row, work):
        result = record(args, row, "FAIL", "line no longer matches the table")
    else:
        output = run_test(work, row, args, cache_env(args, work), ["TB_OPT_FAST=-O0", "UNIT_OPT_FAST=-O0"])
        verdict, detail = verdict_of(output, row)
        result = record(args, row, verdict, f"{detail} (own copy: {reason})", output)
    if not args.keep:
        shutil.rmtree(work, ignore_errors=True)
    return result


def run_proof(row, args):
    """A proof row passes when its equivalence proof does; the proofs read the row from the table."""
    proc = subprocess.run(["make", *shlex.split(row["proof"]), f"TABLE={os.path.abspath(args.table)}"],
                          capture_output=True, text=True)
    if proc.returncode == 0:
        return record(args, row, "PASS", f"proved equivalent by make {row['proof']}", proc.stdout + proc.stderr)
    return record(args, row, "FAIL", f"proof did not pass: make {row['proof']}", proc.stdout + proc.stderr)


def run(args):
    rows = read_table(args.table)
    if args.rows:
        wanted = set(args.rows.split(","))
        rows = [row for row in rows if row.get("id") in wanted]
    os.makedirs(args.results, exist_ok=True)
    os.makedirs(args.build, exist_ok=True)
    args.cache = os.path.abspath(args.cache or os.environ.get("CCACHE_DIR") or os.path.join(args.build, "ccache"))

    # The runner's own result stays FAIL unless every row gets a verdict
    runner_log = os.path.join(args.results, "mutants_runner.log")
    with open(runner_log, "w") as handle:
        handle.write("runner did not finish\nFAIL\n")

    results = []
    benches = collections.defaultdict(list)
    proofs = []
    for row in rows:
        problem = row_problem(row)
        if problem:
            results.append(record(args, row, "FAIL", f"table row not usable: {problem}"))
        elif row["status"] == "proof":
            proofs.append(row)
        else:
            benches[bench_of(row) if args.schema else f"row{row['id']}"].append(row)

    # Each row's edit is found once here. Rows that cannot go into their bench's schema get copies
    # of their own, as does a row whose expression overlaps that of a row taken before it.
    copies = []
    schemas = collections.defaultdict(list)
    for bench, bench_rows in benches.items():
        for row in bench_rows:
            reason = "asked for"
            if args.schema:
                edit = "file is gone"
                if os.path.exists(row["file"]):
                    with open(row["file"]) as handle:
                        edit = schema_edit(handle.read(), row)
                if not isinstance(edit, str):
                    spans = [taken[:2] for other, taken in schemas[bench] if other["file"] == row["file"]]
                    if not any(edit[0] < end and start < edit[1] for start, end in spans):
                        schemas[bench].append((row, edit))
                        continue
                    edit = "overlaps another row's expression"
                reason = edit
            copies.append((row, reason))

    # The top-level bench, the proofs and the own copies take longest, so they start first
    start = time.time()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        order = sorted(schemas, key=lambda bench: bench != "top")
        jobs = [pool.submit(run_bench, bench, schemas[bench], args) for bench in order[:1]]
        jobs += [pool.submit(lambda row: [run_proof(row, args)], row) for row in proofs]
        jobs += [pool.submit(lambda item: [run_copy(item[0], args, item[1])], item) for item in copies]
        jobs += [pool.submit(run_bench, bench, schemas[bench], args) for bench in order[1:]]
        for job in jobs:
            results += job.result()

    details = {row["id"]: row for row in rows}
    counts = collections.Counter()
    for ident, verdict, detail in sorted(results, key=lambda item: int(item[0]) if item[0].isdigit() else 0):
        print(f"mutant {ident}: {detail}", flush=True)
        if detail.startswith("killed"):
            counts["killed"] += 1
        elif detail.startswith("proved"):
            counts["proved equivalent"] += 1
        elif detail.startswith("survived, waived"):
            counts["waived"] += 1
        elif detail.startswith("survived"):
            counts["survived"] += 1
        else:
            counts["not run to a verdict"] += 1
    failed = sum(verdict == "FAIL" for _, verdict, _ in results)
    summary = (f"{len(results)} rows in {time.time() - start:.0f} s: {counts['killed']} killed, "
               f"{counts['proved equivalent']} proved equivalent, {counts['waived']} waived, "
               f"{counts['survived']} survived, {counts['not run to a verdict']} not run to a verdict")
    print(summary)
    missing = set(details) - {ident for ident, _, _ in results}
    with open(runner_log, "w") as handle:
        handle.write(f"{summary}\n")
        if missing:
            handle.write(f"rows without a verdict: {', '.join(sorted(missing))}\nFAIL\n")
        else:
            handle.write("PASS\n")
    return 1 if failed or missing else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="cmd", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--table", required=True)
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", default="pv-mutants")
    draw_cmd.add_argument("--unit", action="append", default=[], help="unit=test")
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--table", required=True)
    run_cmd.add_argument("--build", required=True)
    run_cmd.add_argument("--results", required=True)
    run_cmd.add_argument("--rows", help="comma-separated ids, all rows when absent")
    run_cmd.add_argument("--copies", dest="schema", action="store_false",
                         help="give every row a copy of its own instead of one schema copy a bench")
    run_cmd.add_argument("--keep", action="store_true", help="keep the copies")
    run_cmd.add_argument("--jobs", type=int, default=2)
    run_cmd.add_argument("--build-jobs", type=int, default=2)
    run_cmd.add_argument("--cache")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
