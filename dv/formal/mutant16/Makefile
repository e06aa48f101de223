# Equivalence of a mutant row in the error-event block of pv_rdp, row 16 unless ROW is given.
# The sby file reads the extracted copies from BUILD. The valid target compares each log's line
# and info only with its valid, which is how pv_reg_file reads them, for a row that changes a
# reset value (row 55).
ROOT  := ../../..
BUILD := $(ROOT)/build/formal/mutant16
ROW   ?= 16
TABLE ?= $(ROOT)/dv/mutants/mutants.tsv

.PHONY: all valid extract clean

all: extract
	sby -f -d $(BUILD)/pdr mutant16.sby pdr
	sby -f -d $(BUILD)/kind mutant16.sby kind
	sby -f -d $(BUILD)/cover mutant16.sby cover

valid: extract
	sby -f -d $(BUILD)/pdr_valid mutant16.sby pdr_valid
	sby -f -d $(BUILD)/kind_valid mutant16.sby kind_valid
	sby -f -d $(BUILD)/cover mutant16.sby cover

extract:
	mkdir -p $(BUILD)
	python3 extract.py --rtl $(ROOT)/rtl/pv_rdp.v --table $(TABLE) --row $(ROW) \
	  --gold $(BUILD)/gold.v --gate $(BUILD)/gate.v

clean:
	rm -rf $(BUILD)
