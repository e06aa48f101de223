#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table and runs them against their tests."""
import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile

FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "ci", "note"]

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
    if not re.fullmatch(r"(unit|top)_\w+", row["test"]):
        return "test is neither unit_<bench>_<test> nor top_<test>_s<seed>"
    if row["ci"] not in ("yes", "no", "waived"):
        return "ci is not yes, no or waived"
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
            "old": text.strip(), "new": mutated.strip(), "test": units[unit], "ci": "no", "note": "",
        })
        next_id += 1
    write_table(args.table, rows)
    print(f"{len(picks)} rows added to {args.table}")


def apply(row, root):
    path = os.path.join(root, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved since the draw; it counts as gone unless found once.
        found = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return False
        index = found[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    return True


def verdict_of(output, ident, waived):
    if "MUTANT-BUILD-ERROR" in output:
        return "FAIL", "does not build, row to be removed"
    if "MUTANT-TIMEOUT" in output:
        return "FAIL", "test ran out of wall-clock time, which is not a kill"
    if re.search(r"^FAIL (unit|top)_", output, re.M):
        return "PASS", "killed"
    if re.search(r"^PASS (unit|top)_", output, re.M):
        if ident in waived:
            return "PASS", "survived, waived in the table"
        return "FAIL", "survived"
    return "FAIL", "test did not run"


def run_one(row, args, waived):
    log = os.path.join(args.results, f"mutant_{row['id']}.log")
    problem = row_problem(row)
    if problem:
        with open(log, "w") as handle:
            handle.write(f"mutant {row['id']} table row not usable: {problem}\nFAIL\n")
        return row["id"], "FAIL", problem

    work = os.path.abspath(os.path.join(args.build, f"m{row['id']}"))
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    if not apply(row, work):
        verdict, detail = "FAIL", "line no longer matches the table"
    else:
        # Every copy shares one object cache. Paths under the copy are hashed as relative ones,
        # so an unchanged generated file hits whatever folder its copy was built in.
        env = dict(os.environ, CCACHE_DIR=args.cache, CCACHE_BASEDIR=work, CCACHE_NOHASHDIR="true")

        # A copy compiles its whole C++ at -O0, about half to a third of the processor time of -O1.
        # Its one test runs about ten times slower, which costs minutes only when the hang watchdog kills.
        proc = subprocess.run(
            ["make", "-C", work, "BUILD=build", "RESULTS=build/results", f"JOBS={args.build_jobs}",
             "TB_OPT_FAST=-O0", "UNIT_OPT_FAST=-O0", f"mutant-test-{row['test']}"],
            capture_output=True, text=True, env=env,
        )
        output = proc.stdout + proc.stderr
        verdict, detail = verdict_of(output, row["id"], waived)
        test_log = os.path.join(work, "build", "mutant_test.log")
        if os.path.exists(test_log):
            with open(test_log) as handle:
                output += "".join(handle.readlines()[-40:])
        with open(log + ".out", "w") as handle:
            handle.write(output)
    with open(log, "w") as handle:
        handle.write(f"mutant {row['id']} {row['file']}:{row['line']} {detail}\n{verdict}\n")
    shutil.rmtree(work, ignore_errors=True)
    return row["id"], verdict, detail


def run(args):
    rows = read_table(args.table)
    os.makedirs(args.results, exist_ok=True)
    args.cache = os.path.abspath(args.cache or os.environ.get("CCACHE_DIR") or os.path.join(args.build, "ccache"))

    # The runner's own result stays FAIL unless every chosen row gets a verdict
    runner_log = os.path.join(args.results, "mutants_runner.log")
    with open(runner_log, "w") as handle:
        handle.write("runner did not finish\nFAIL\n")

    waived = {row["id"] for row in rows if row.get("ci") == "waived"}
    chosen = [row for row in rows if not args.ci or row.get("ci") == "yes" or row_problem(row)]

    # Top-level rows take longest, so they start first
    chosen.sort(key=lambda row: not str(row.get("test")).startswith("top_"))
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for ident, verdict, detail in pool.map(lambda row: run_one(row, args, waived), chosen):
            print(f"mutant {ident}: {detail}", flush=True)
            failed += verdict == "FAIL"
    with open(runner_log, "w") as handle:
        handle.write(f"{len(chosen)} rows run, {failed} failed\nPASS\n")
    return 1 if failed else 0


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
    run_cmd.add_argument("--ci", action="store_true")
    run_cmd.add_argument("--jobs", type=int, default=4)
    run_cmd.add_argument("--build-jobs", type=int, default=2)
    run_cmd.add_argument("--cache")
    args = parser.parse_args()
    if args.cmd == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
