# Synthesis and layout through the OpenROAD flow in FLOW_HOME.
# `make synth` maps each unit as its own design (four at once), then pv_top,
# and times every netlist at both corners; syn/report.sh collects the figures.

BUILD  ?= $(CURDIR)/../build/syn
UNITS  ?= pv_port pv_msk pv_que pv_wdp pv_rdp pv_sch pv_bnk pv_act pv_bst pv_phy pv_pwr pv_reg
JOBS   ?= 4
# Units mapped with their submodules kept, so that ABC maps each submodule on its own
HIER_UNITS ?= pv_sch
PLAT    = $(FLOW_HOME)/platforms/asap7
ORFS    = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk ABC_AREA=1

.PHONY: synth synth-units synth-top sta ports pnr check-flow $(addprefix unit-,$(UNITS)) $(addprefix generic-,$(UNITS)) $(addprefix pnr-,$(UNITS)) $(addprefix eco-,$(UNITS))

synth: synth-units
	$(MAKE) synth-top
	sh report.sh $(BUILD) $(UNITS) pv_top

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }

synth-units: check-flow
	$(MAKE) -j $(JOBS) $(addprefix unit-,$(UNITS))

# unit-<name>: map one unit with the unit SDC, then time it. PNR_DEPTHS=1 maps it flat at its
# layout depths, as its layout does, in the pnr_depths directory of its build.
UNIT_DIR = $*$(if $(PNR_DEPTHS),/pnr_depths)

$(addprefix unit-,$(UNITS)): unit-%:
	mkdir -p $(BUILD)/$(UNIT_DIR)
	$(ORFS) DESIGN_NAME=$* WORK_HOME=$(BUILD)/$(UNIT_DIR) \
	  SYNTH_HIERARCHICAL=$(if $(PNR_DEPTHS),0,$(if $(filter $*,$(HIER_UNITS)),1,0)) \
	  $(if $(and $(PNR_DEPTHS),$(PNR_PARAMS_$*)),VERILOG_TOP_PARAMS="$(subst =, ,$(PNR_PARAMS_$*))") \
	  SDC_FILE=$(CURDIR)/unit.sdc NUM_CORES=2 synth > $(BUILD)/$(UNIT_DIR)/flow.log 2>&1
	$(MAKE) sta DESIGN=$* DIR=$(UNIT_DIR) SDC=$(CURDIR)/unit.sdc

synth-top: check-flow
	mkdir -p $(BUILD)/pv_top
	$(ORFS) DESIGN_NAME=pv_top WORK_HOME=$(BUILD)/pv_top NUM_CORES=4 synth > $(BUILD)/pv_top/flow.log 2>&1
	$(MAKE) sta DESIGN=pv_top SDC=$(CURDIR)/constraint.sdc CROSS=1

# sta DESIGN=<name> SDC=<file> [DIR=<build subdirectory>] [CROSS=1]: time a mapped netlist at the
# slow and fast corners
STA_DIR = $(BUILD)/$(or $(DIR),$(DESIGN))

sta:
	for corner in SS FF; do \
	  $(if $(CROSS),CROSS=1) CORNER=$$corner DESIGN=$(DESIGN) NETLIST=$(STA_DIR)/results/asap7/$(DESIGN)/base/1_2_yosys.v \
	    PLATFORM_DIR=$(PLAT) SDC_FILE=$(SDC) sta -no_init -exit sta.tcl > $(STA_DIR)/sta_$$corner.log 2>&1 || exit 1; \
	done

# ports DESIGN=<name> [SDC=<file>]: latest arrival at every output and longest path from every
# input at SS, with every port delay at zero, for the sender and receiver shares of unit.sdc
ports:
	CORNER=SS DESIGN=$(DESIGN) NETLIST=$(BUILD)/$(DESIGN)/results/asap7/$(DESIGN)/base/1_2_yosys.v \
	  PLATFORM_DIR=$(PLAT) SDC_FILE=$(or $(SDC),$(CURDIR)/unit.sdc) sta -no_init -exit ports.tcl > $(BUILD)/$(DESIGN)/ports_SS.log 2>&1

# LAYOUT
# pv_top whole does not route within the machine's memory, so every unit is laid out on its own
# with the unit SDC, one after another. PNR_STAGE stops a large unit early (place, grt or finish).
# The port delays of a laid-out unit start from the arrival of its own clock at one of its flops
# (unit.sdc), and a unit with many ports gets a lower utilization so that its pins fit on the die edge.
PNR_UNITS ?= pv_pwr pv_reg pv_bst pv_phy pv_act pv_msk pv_wdp pv_port pv_bnk pv_que pv_rdp pv_sch
PNR_STAGE ?= finish
PNR_CORES ?= 4
# Repair aims past zero, because the extracted parasitics after routing are a little worse
# than the estimates that timing repair works from.
PNR_SETUP_MARGIN ?= 30
PNR_HOLD_MARGIN ?= 30
PNR_UTIL_pv_bnk = 34
# pv_que and pv_sch keep 5,533 and 6,367 pins at their layout depths, more than the die edge holds
# at 40% on one layer pair, so their pins also take the M6 and M7 tracks.
PNR_PINS_H_pv_que = M4 M6
PNR_PINS_V_pv_que = M5 M7
PNR_PINS_H_pv_sch = M4 M6
PNR_PINS_V_pv_sch = M5 M7
# Each write entry's word flags pass through pv_que to its view for pv_sch within the cycle. The
# pins of one entry are placed together, as pv_que sits between pv_wdp and pv_sch on the chip, and
# the layout maps its logic for speed.
PNR_IO_CONSTRAINTS_pv_que = pv_que_pins.tcl
PNR_ABC_SPEED_pv_que = 1
# The ports on those paths take no port buffers in its layout
PNR_PRE_PLACE_pv_que = pv_que_through_keep.tcl
PNR_POST_PLACE_pv_que = pv_que_through_free.tcl
# Nine register-file macros leave too few routing channels at 40%
PNR_UTIL_pv_phy = 30
# The macro placer sets pv_phy's macros in two rows on the bottom and top edges. Every net from a
# pin on the edge behind a row has to cross it on M5 or M7, so the pins keep off those spans (um
# from the lower left corner, for the rows at this halo and utilization) and sit three tracks
# apart. The wider halo leaves 8 um channels, where two macros can face each other with 412 pins.
PNR_MACRO_HALO_pv_phy = 4 4
PNR_PIN_ARGS_pv_phy = -min_distance 3 -min_distance_in_tracks -exclude bottom:0-81 -exclude top:0-65

# The largest units do not route in the machine's memory at the product's depths, so their layout
# takes smaller buffers or queues, given as top-level parameters of the unit (name=value).
# Synthesis, simulation and pv_top keep the depths of rtl/include/pv_cfg.vh.
PNR_PARAMS_pv_rdp = SLOTS=32
PNR_PARAMS_pv_que = RQ_DEPTH=16 WQ_DEPTH=12
PNR_PARAMS_pv_sch = RQ_DEPTH=8 WQ_DEPTH=6

pnr: check-flow
	for unit in $(PNR_UNITS); do $(MAKE) pnr-$$unit || true; done
	sh pnr_report.sh $(BUILD)/pnr $(PNR_UNITS)

$(addprefix pnr-,$(UNITS)): pnr-%: check-flow
	mkdir -p $(BUILD)/pnr/$*
	start=$$(date +%s); \
	echo $(PNR_STAGE) > $(BUILD)/pnr/$*/stage; \
	/usr/bin/time -f %M -o $(BUILD)/pnr/$*/peak_kb \
	  $(ORFS) DESIGN_NAME=$* WORK_HOME=$(BUILD)/pnr/$* SYNTH_HIERARCHICAL=0 \
	  $(if $(PNR_UTIL_$*),CORE_UTILIZATION=$(PNR_UTIL_$*)) \
	  $(if $(PNR_PINS_H_$*),IO_PLACER_H="$(PNR_PINS_H_$*)" IO_PLACER_V="$(PNR_PINS_V_$*)") \
	  $(if $(PNR_MACRO_HALO_$*),MACRO_PLACE_HALO="$(PNR_MACRO_HALO_$*)") \
	  $(if $(PNR_PIN_ARGS_$*),PLACE_PINS_ARGS="$(PNR_PIN_ARGS_$*)") \
	  $(if $(PNR_IO_CONSTRAINTS_$*),IO_CONSTRAINTS=$(CURDIR)/$(PNR_IO_CONSTRAINTS_$*)) \
	  $(if $(PNR_ABC_SPEED_$*),ABC_AREA=0) \
	  $(if $(PNR_PRE_PLACE_$*),PRE_GLOBAL_PLACE_TCL=$(CURDIR)/$(PNR_PRE_PLACE_$*)) \
	  $(if $(PNR_POST_PLACE_$*),POST_GLOBAL_PLACE_TCL=$(CURDIR)/$(PNR_POST_PLACE_$*)) \
	  $(if $(PNR_PARAMS_$*),VERILOG_TOP_PARAMS="$(subst =, ,$(PNR_PARAMS_$*))") \
	  SETUP_SLACK_MARGIN=$(PNR_SETUP_MARGIN) HOLD_SLACK_MARGIN=$(PNR_HOLD_MARGIN) \
	  SDC_FILE=$(CURDIR)/unit.sdc NUM_CORES=$(PNR_CORES) $(PNR_STAGE) > $(BUILD)/pnr/$*/flow.log 2>&1; \
	status=$$?; echo $$(( $$(date +%s) - start )) > $(BUILD)/pnr/$*/runtime_s; exit $$status

# eco-<name>: hold repair at the fast corner on a routed unit, written to eco/ in its layout build,
# then timed by pnr_report.sh from there. It is kept out of pnr and CI, because the detailed router
# takes the whole unit again and runs about as long as the flow's routing.
ECO_HOLD_MARGIN ?= 10

$(addprefix eco-,$(UNITS)): eco-%: check-flow
	mkdir -p $(BUILD)/pnr/$*/eco
	start=$$(date +%s); \
	cd $(BUILD)/pnr/$*/eco && \
	ECO_INPUT=$(BUILD)/pnr/$*/results/asap7/$*/base/5_2_route.odb ECO_DIR=$(BUILD)/pnr/$*/eco \
	  ECO_HOLD_MARGIN=$(ECO_HOLD_MARGIN) PLATFORM_DIR=$(PLAT) SDC_FILE=$(CURDIR)/unit.sdc \
	  /usr/bin/time -f %M -o $(BUILD)/pnr/$*/eco/peak_kb \
	  openroad -no_init -threads $(PNR_CORES) -metrics $(BUILD)/pnr/$*/eco/metrics.json -exit \
	  $(CURDIR)/eco_hold.tcl > $(BUILD)/pnr/$*/eco/eco.log 2>&1; \
	status=$$?; echo $$(( $$(date +%s) - start )) > $(BUILD)/pnr/$*/eco/runtime_s; \
	[ $$status -eq 0 ] || exit $$status; \
	ECO=1 sh $(CURDIR)/pnr_report.sh $(BUILD)/pnr $*

# generic-<name>: Yosys gate count of one unit per submodule, without mapping. PNR_DEPTHS=1 counts
# the unit at its layout depths, in the pnr_depths directory of its build.
GENERIC_OUT = $(BUILD)/$*$(if $(PNR_DEPTHS),/pnr_depths)

$(addprefix generic-,$(UNITS)): generic-%:
	mkdir -p $(GENERIC_OUT)
	ROOT=$(CURDIR)/.. DESIGN=$* OUT=$(GENERIC_OUT) PLATFORM_DIR=$(PLAT) \
	  TOP_PARAMS="$(if $(PNR_DEPTHS),$(PNR_PARAMS_$*))" \
	  yosys -q -l $(GENERIC_OUT)/generic.log -c generic.tcl
