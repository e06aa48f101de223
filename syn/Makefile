# Synthesis and layout through the OpenROAD flow in FLOW_HOME

BUILD  ?= $(CURDIR)/../build/syn
DESIGN ?= pv_top
WORK    = $(BUILD)/$(DESIGN)
ORFS    = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk DESIGN_NAME=$(DESIGN) \
          WORK_HOME=$(WORK) NUM_CORES=$(shell nproc)

.PHONY: synth pnr

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(ORFS) synth
	NETLIST=$(WORK)/results/asap7/$(DESIGN)/base/1_synth.v PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  SDC_FILE=$(CURDIR)/constraint.sdc sta -no_init -exit sta.tcl | tee $(WORK)/sta.log

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(ORFS) finish
