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

.PHONY: row-% prove-% induct-% equiv-%

row-%:
	python3 miter.py --root $(ROOT) --table $(TABLE) --row $* --depth $(DEPTH) --work $(BUILD)/row$* --extra $(EXTRA_$*)

prove-%:
	python3 miter.py --root $(ROOT) --table $(TABLE) --row $* --depth $(DEPTH) --work $(BUILD)/prove$* --extra $(EXTRA_$*) --prove

# Yosys equivalence check, for a row whose copy differs only in logic that has no reader
equiv-%:
	python3 miter.py --root $(ROOT) --table $(TABLE) --row $* --work $(BUILD)/equiv$* --equiv

# k-induction with the registers of both copies paired, for a row that changes the reset value
# of a register read only under GUARD
induct-%:
	python3 miter.py --root $(ROOT) --table $(TABLE) --row $* --depth $(or $(INDUCT_DEPTH),2) --work $(BUILD)/induct$* --guard $(GUARD)
