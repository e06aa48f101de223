#!/usr/bin/env python3
"""Cuts the error-event block out of pv_rdp into a module of its own, as is and with a mutant row applied."""
import argparse
import csv
import re
import sys

NAMES = ["clk", "rst_n", "ret_valid_s2", "ret_err_s2", "ret_line_s2", "ret_ce_s2", "ret_ue_s2", "ret_poison_s2",
         "ret_syndrome_s2", "rdp_ce_valid", "rdp_ce_line", "rdp_ce_info", "rdp_ue_valid", "rdp_ue_line", "rdp_ue_info"]

DECLS = """  input wire clk;
  input wire rst_n;
  input wire ret_valid_s2;
  input wire ret_err_s2;
  input wire [PV_LINE_W-1:0] ret_line_s2;
  input wire [PV_MASK_W-1:0] ret_ce_s2;
  input wire [PV_MASK_W-1:0] ret_ue_s2;
  input wire [PV_MASK_W-1:0] ret_poison_s2;
  input wire [PV_WORDS*PV_CHECK_W-1:0] ret_syndrome_s2;
  output wire rdp_ce_valid;
  output wire [PV_LINE_W-1:0] rdp_ce_line;
  output wire [INFO_W-1:0] rdp_ce_info;
  output wire rdp_ue_valid;
  output wire [PV_LINE_W-1:0] rdp_ue_line;
  output wire [INFO_W-1:0] rdp_ue_info;
"""


def mutant_row(table, ident):
    with open(table) as handle:
        rows = csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t")
        for row in rows:
            if row["id"] == ident:
                return row
    sys.exit(f"no row {ident} in {table}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--table", required=True)
    parser.add_argument("--row", required=True)
    parser.add_argument("--gold", required=True)
    parser.add_argument("--gate", required=True)
    args = parser.parse_args()

    with open(args.rtl) as handle:
        lines = handle.read().splitlines()
    row = mutant_row(args.table, args.row)
    if row["file"] != "rtl/pv_rdp.v":
        sys.exit(f"row {args.row} is not in pv_rdp")

    # Block boundaries and the local parameters it uses. The port list has a section of the same name.
    total = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if len(total) != 1:
        sys.exit(f"row {args.row} is not found once in {args.rtl}")
    start = max(n for n, text in enumerate(lines) if text.strip() == "// ERROR EVENTS" and n < total[0])
    stop = next(n for n, text in enumerate(lines) if n > start and text.strip().startswith("// ") and text.strip().isupper())
    params = [text for text in lines if re.match(r"\s*localparam (INFO_W|WORD_SEL_W)\b", text)]
    block = lines[start:stop]

    # The runner also finds a line that has moved since the draw, so the line number is not used
    hits = [n for n, text in enumerate(block) if text.strip() == row["old"]]
    if len(hits) != 1:
        sys.exit(f"row {args.row} is not found once inside the error-event block")
    mutated = list(block)
    indent = block[hits[0]][: len(block[hits[0]]) - len(block[hits[0]].lstrip())]
    mutated[hits[0]] = indent + row["new"]

    # Nothing outside the block may read a signal that the row changes
    target = re.match(r"\s*(\w+)\s*<?=", row["old"]).group(1)
    outside = [n + 1 for n, text in enumerate(lines) if (n < start or n >= stop) and re.search(rf"\b{target}\b", text)]
    if outside:
        sys.exit(f"{target} is also read at lines {outside} of {args.rtl}")

    for name, body in ((args.gold, block), (args.gate, mutated)):
        module = "pv_rdp_log_gold" if name == args.gold else "pv_rdp_log_gate"
        with open(name, "w") as handle:
            handle.write(f"module {module} (\n" + ",\n".join(f"    {name}" for name in NAMES) + "\n);\n")
            handle.write('  `include "pv_cfg.vh"\n')
            handle.write("\n".join(params) + "\n\n" + DECLS)
            handle.write("  integer word_idx;\n\n")
            handle.write("\n".join(body) + "\nendmodule\n")
    print(f"row {args.row}: {target} at {args.rtl}:{start + hits[0] + 1}, block lines {start + 1} to {stop}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
