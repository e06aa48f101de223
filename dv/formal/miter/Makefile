# Bounded search for a difference between a mutant row and its product module (row-N),
# or an unbounded proof that there is none (prove-N). A failing assertion means the row is
# not equivalent, and the trace shows where.
ROOT  := ../../..
BUILD := $(ROOT)/build/formal/miter
TABLE ?= $(ROOT)/dv/mutants/mutants.tsv
DEPTH ?= 14

.PHONY: row-% prove-%

row-%:
	python3 miter.py --root $(ROOT) --table $(TABLE) --row $* --depth $(DEPTH) --work $(BUILD)/row$*

prove-%:
	python3 miter.py --root $(ROOT) --table $(TABLE) --row $* --depth $(DEPTH) --work $(BUILD)/prove$* --prove
