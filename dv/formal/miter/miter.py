#!/usr/bin/env python3
"""Writes a whole-module miter of one mutant row against its product module, for a bounded search or a proof."""
import argparse
import csv
import os
import subprocess
import sys

SBY = """[options]
mode {mode}
depth {depth}

[engines]
{engine}

[script]
read_rtlil miter.il
prep -top miter
{aig_prep}
[files]
miter.il
"""


def mutant_row(table, ident):
    with open(table) as handle:
        for row in csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"):
            if row["id"] == ident:
                return row
    sys.exit(f"no row {ident} in {table}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--row", required=True)
    parser.add_argument("--depth", type=int, default=14)
    parser.add_argument("--work", required=True)
    parser.add_argument("--prove", action="store_true", help="unbounded proof by abc pdr")
    parser.add_argument("--extra", nargs="*", default=[], help="submodule sources both copies share")
    args = parser.parse_args()

    row = mutant_row(args.table, args.row)
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(args.root, row["file"])) as handle:
        lines = handle.read().splitlines()
    index = int(row["line"]) - 1
    if lines[index].strip() != row["old"]:
        sys.exit(f"row {args.row}: line {row['line']} of {row['file']} no longer matches")

    # Both copies are renamed, and the second one takes the row
    os.makedirs(args.work, exist_ok=True)
    gold = "\n".join(lines).replace(f"module {module} ", f"module {module}_gold ", 1)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    gate = "\n".join(lines).replace(f"module {module} ", f"module {module}_gate ", 1)
    for name, text in (("gold.v", gold), ("gate.v", gate)):
        with open(os.path.join(args.work, name), "w") as handle:
            handle.write(text + "\n")

    # Flip-flops start at zero in both copies, then reset and every input are free
    include = os.path.join(os.path.abspath(args.root), "rtl", "include")
    shared = " ".join(os.path.abspath(os.path.join(args.root, name)) for name in args.extra)
    script = f"""read_verilog -I {include} gold.v gate.v {shared}
prep
async2sync
miter -equiv -flatten -make_assert -ignore_gold_x {module}_gold {module}_gate miter
hierarchy -top miter
setundef -undriven -init -zero
prep -top miter
write_rtlil miter.il
"""
    with open(os.path.join(args.work, "miter.ys"), "w") as handle:
        handle.write(script)
    with open(os.path.join(args.work, "bmc.sby"), "w") as handle:
        if args.prove:
            # The AIG for pdr takes no x bits, so those left by the techmap become free values
            handle.write(SBY.format(mode="prove", depth=args.depth, engine="abc pdr",
                                    aig_prep="flatten\nmemory_map\nopt -full\ntechmap\nopt -fast\nsetundef -anyseq\n"))
        else:
            handle.write(SBY.format(mode="bmc", depth=args.depth, engine="smtbmc yices", aig_prep=""))
    subprocess.run(["yosys", "-q", "miter.ys"], cwd=args.work, check=True)
    proc = subprocess.run(["sby", "-f", "bmc.sby"], cwd=args.work, capture_output=True, text=True)
    summary = [line for line in proc.stdout.splitlines() if "summary" in line or "DONE" in line]
    print("\n".join(summary))
    if args.prove and "DONE (PASS" not in proc.stdout:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
