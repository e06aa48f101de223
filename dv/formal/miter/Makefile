# Bounded search for a difference between a mutant row and its product module (row-N),
# or an unbounded proof that there is none (prove-N, induct-N, equiv-N). A failing assertion means the
# row is not equivalent, and the trace shows where.
ROOT  := ../../..
BUILD := $(ROOT)/build/formal/miter
TABLE ?= $(ROOT)/dv/mutants/mutants.tsv
DEPTH ?= 14

# Submodules of a row's module, shared by both copies
EXTRA_46 := rtl/pv_sch_eff.v
EXTRA_47 := rtl/pv_sch_eff.v
EXTRA_80 := rtl/common/pv_ram_1r1w.v rtl/common/pv_ram_flops.v rtl/common/pv_fifo.v rtl/common/pv_secded_enc.v

.PHONY: row-% prove-% induct-% equiv-%

row-%:
	python3 miter.py --root $(ROOT) --table $(TABLE) --row $* --depth $(DEPTH) --work $(BUILD)/row$* --extra $(EXTRA_$*)

prove-%:
	python3 miter.py --root $(ROOT) --table $(TABLE) --row $* --depth $(DEPTH) --work $(BUILD)/prove$* --extra $(EXTRA_$*) --prove

# k-induction with the registers of both copies paired, for a row that changes the reset value
# of a register read only under GUARD
induct-%:
	python3 miter.py --root $(ROOT) --table $(TABLE) --row $* --depth $(or $(INDUCT_DEPTH),2) --work $(BUILD)/induct$* --guard $(GUARD)

# Yosys equivalence with every register and memory bit of the two copies paired by name, for a row
# whose copy differs only in logic that has no reader, or in a module whose memory contents the
# whole-module miter leaves free in each copy
equiv-%:
	python3 miter.py --root $(ROOT) --table $(TABLE) --row $* --work $(BUILD)/equiv$* --extra $(EXTRA_$*) --equiv
