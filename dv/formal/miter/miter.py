#!/usr/bin/env python3
"""Writes a whole-module miter of one mutant row against its product module, for a bounded search or a proof."""
import argparse
import csv
import json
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


INDUCT_SBY = """[options]
mode prove
depth {depth}

[engines]
smtbmc yices

[script]
read_slang -I {include} gold.v gate.v induct.sv --top induct
prep -top induct

[files]
gold.v
gate.v
induct.sv
"""


def induct_harness(work, include, module, target, guard):
    """Both copies side by side with every output and every register equal, except that the
    row's register is equal only while its guard is set in the gold copy."""
    subprocess.run(["yosys", "-q", "-p", f"read_verilog -I {include} gold.v; prep -top {module}_gold; "
                    "write_json gold.json"], cwd=work, check=True)
    with open(os.path.join(work, "gold.json")) as handle:
        design = json.load(handle)["modules"][f"{module}_gold"]
    ports = design["ports"]
    names = {}
    for name, net in design["netnames"].items():
        if not net["hide_name"]:
            names[tuple(net["bits"])] = name
    registers = sorted({names[tuple(cell["connections"]["Q"])] for cell in design["cells"].values()
                        if cell["type"] in ("$adff", "$dff", "$adffe", "$dffe", "$sdff", "$aldff")
                        and tuple(cell["connections"]["Q"]) in names})
    if target not in registers:
        sys.exit(f"{target} is not a register of {module}")

    lines = ["module induct ("]
    inputs = [n for n, p in ports.items() if p["direction"] == "input"]
    outputs = [n for n, p in ports.items() if p["direction"] == "output"]
    lines.append(",\n".join(f"    input wire [{len(ports[n]['bits'])-1}:0] {n}" for n in inputs))
    lines.append(");")
    for copy in ("gold", "gate"):
        for n in outputs:
            lines.append(f"  wire [{len(ports[n]['bits'])-1}:0] {copy}_{n};")
        conns = [f".{n}({n})" for n in inputs] + [f".{n}({copy}_{n})" for n in outputs]
        lines.append(f"  {module}_{copy} u_{copy} ({', '.join(conns)});")
    lines += ["  reg started = 1'b0;", "  always @(posedge clk) started <= 1'b1;",
              "  always @(*) if (!started) assume (!rst_n);", "  always @(*) begin"]
    # An output driven by the row's register is compared only under the guard, as its readers do
    for n in outputs:
        check = f"gold_{n} == gate_{n}"
        if n == target:
            check = f"!u_gold.{guard} || ({check})"
        lines.append(f"    assert ({check});")
    for reg in registers:
        check = f"u_gold.{reg} == u_gate.{reg}"
        if reg == target:
            check = f"!u_gold.{guard} || ({check})"
        lines.append(f"    if (started) assert ({check});")
    lines += ["  end", "endmodule", ""]
    with open(os.path.join(work, "induct.sv"), "w") as handle:
        handle.write("\n".join(lines))
    return len(registers)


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
    parser.add_argument("--guard", help="k-induction with every register equal, the row's only under this register")
    parser.add_argument("--equiv", action="store_true",
                        help="Yosys equivalence check with the registers and memory bits of both copies paired by name")
    parser.add_argument("--extra", nargs="*", default=[], help="submodule sources both copies share")
    args = parser.parse_args()

    row = mutant_row(args.table, args.row)
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    with open(os.path.join(args.root, row["file"])) as handle:
        lines = handle.read().splitlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A line that has moved is taken where it is found once
        found = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            sys.exit(f"row {args.row}: line {row['line']} of {row['file']} no longer matches")
        index = found[0]

    # Both copies are renamed, and the second one takes the row
    os.makedirs(args.work, exist_ok=True)
    gold = "\n".join(lines).replace(f"module {module} ", f"module {module}_gold ", 1)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    gate = "\n".join(lines).replace(f"module {module} ", f"module {module}_gate ", 1)
    for name, text in (("gold.v", gold), ("gate.v", gate)):
        with open(os.path.join(args.work, name), "w") as handle:
            handle.write(text + "\n")

    include = os.path.join(os.path.abspath(args.root), "rtl", "include")
    shared = " ".join(os.path.abspath(os.path.join(args.root, name)) for name in args.extra)
    if args.guard:
        target = row["old"].split("<=")[0].strip()
        count = induct_harness(args.work, include, module, target, args.guard)
        with open(os.path.join(args.work, "induct.sby"), "w") as handle:
            handle.write(INDUCT_SBY.format(depth=args.depth, include=include))
        proc = subprocess.run(["sby", "-f", "induct.sby"], cwd=args.work, capture_output=True, text=True)
        summary = [line for line in proc.stdout.splitlines() if "summary" in line or "DONE" in line]
        print(f"{count} registers paired, {target} only while {args.guard}")
        print("\n".join(summary))
        return 0 if "DONE (PASS" in proc.stdout else 1

    # Every register and memory bit of the two copies is paired by name, and each pair and output
    # is proved equal one step on from equal pairs, which is an induction from equal states
    if args.equiv:
        script = f"""read_verilog -I {include} gold.v gate.v {shared}
hierarchy -check
proc
flatten
memory
async2sync
opt_clean
opt_merge
opt_clean
equiv_make {module}_gold {module}_gate equiv
hierarchy -top equiv
equiv_struct
equiv_status
equiv_simple
equiv_status -assert
"""
        with open(os.path.join(args.work, "equiv.ys"), "w") as handle:
            handle.write(script)
        proc = subprocess.run(["yosys", "-q", "-l", "equiv.log", "equiv.ys"], cwd=args.work,
                              capture_output=True, text=True)
        with open(os.path.join(args.work, "equiv.log")) as handle:
            status = [line.strip() for line in handle if "are proven" in line or "successfully" in line]
        print("\n".join(status[-2:]))
        return proc.returncode

    # Flip-flops start at zero in both copies, then reset and every input are free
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
