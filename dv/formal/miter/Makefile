# Bounded search for a difference between a mutant row and its product module.
# A failing assertion means the row is not equivalent, and the trace shows where.
ROOT  := ../../..
BUILD := $(ROOT)/build/formal/miter
TABLE ?= $(ROOT)/dv/mutants/mutants.tsv
DEPTH ?= 14

.PHONY: row-%

row-%:
	python3 miter.py --root $(ROOT) --table $(TABLE) --row $* --depth $(DEPTH) --work $(BUILD)/row$*
