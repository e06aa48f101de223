# TOP-LEVEL TESTBENCH
BUILD     ?= build
RESULTS   ?= $(BUILD)/results
VERILATOR ?= verilator
JOBS      ?= 4

TB_BUILD   ?= $(BUILD)/tb
TB_RTL_F   ?= rtl/pv_top.f
TB_LIST    ?= dv/tests/top.list
TB_CHK_F   ?= dv/checkers/pv_checkers.f
TB_TIMEOUT ?= 900
TB_SRC     := dv/tb/pv_tb_if.sv dv/tb/pv_tb_pkg.sv dv/tb/pv_top_checker.sv dv/tb/tb_top.sv
TB_INC     := $(wildcard dv/tb/*.svh)
TB_RTL     := $(shell sed -n '/^[^+]/p' $(TB_RTL_F) 2>/dev/null)
TB_CHK     := $(if $(wildcard $(TB_CHK_F)),-f $(TB_CHK_F))
TB_BIN     := $(TB_BUILD)/obj/Vtb_top

# Waivers: the harness unpacks DUT buses into narrower fields on purpose (WIDTH), and
# the bench includes the whole configuration set, most of which it does not use (UNUSED*).
# UNOPTFLAT only slows the simulation; combinational loops are the elab target's to find.
TB_WAIVERS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL -Wno-UNOPTFLAT

# The generated C++ is split small and compiled at low optimization, which builds about six times
# faster than the default for a small loss of simulation speed. The mutant copies compile the
# fast path at -O0 as well (TB_OPT_FAST), because they run one short test each.
# ccache, when present, serves the mutant copies every compile unit that their fault leaves unchanged.
# The cache lives in the build folder of the clone that starts the run.
TB_OBJCACHE := $(shell command -v ccache 2>/dev/null)
TB_OPT_FAST ?= -O1
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
TB_FLAGS := --binary --timing --assert --timescale 1ns/1ps -j $(JOBS) --x-assign unique --x-initial unique \
            --output-split 20000 -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=$(TB_OPT_FAST) OBJCACHE=$(TB_OBJCACHE)" \
            $(TB_WAIVERS) +incdir+dv/tb --top-module tb_top -Mdir $(TB_BUILD)/obj -o Vtb_top

.PHONY: tb-build tb-run test-top

tb-build: $(TB_BIN)

# The units' own bound checkers run in every top-level test as well
$(TB_BIN): $(TB_SRC) $(TB_INC) $(TB_RTL_F) $(TB_RTL) $(wildcard $(TB_CHK_F) dv/checkers/*.sv)
	mkdir -p $(TB_BUILD)
	$(VERILATOR) $(TB_FLAGS) -f $(TB_RTL_F) $(TB_CHK) $(TB_SRC) || { rm -f $@; exit 1; }

# One test: make tb-run TEST=smoke SEED=1
TEST ?= smoke
SEED ?= 1
tb-run: $(TB_BIN)
	$(TB_BIN) +TEST=$(TEST) +SEED=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2

# A coverage run names one data file per test
TB_COV_ARGS = $(if $(COV_DAT),+verilator+coverage+file+$(COV_DAT)/$$tag.dat)

# Every test of the list; each log ends in PASS or FAIL for the summary, a bench that does not
# build included. A list line is the test, its seed and any plusargs of its own.
test-top:
	-@$(MAKE) --no-print-directory tb-build
	@mkdir -p $(RESULTS); \
	grep -v '^[[:space:]]*$$' $(TB_LIST) | xargs -P $(JOBS) -L 1 sh -c ' \
	  tag=top_$$0_s$$1; log=$(RESULTS)/$$tag.log; test=$$0; seed=$$1; shift; \
	  if [ ! -x $(TB_BIN) ]; then \
	    echo "top-level testbench did not build" > $$log; echo "FAIL $$tag" | tee -a $$log; \
	  elif timeout $(TB_TIMEOUT) $(TB_BIN) +TEST=$$test +SEED=$$seed +verilator+seed+$$seed \
	       +verilator+rand+reset+2 $(TB_COV_ARGS) "$$@" > $$log 2>&1 && grep -q "^PASS" $$log; then \
	    echo "PASS $$tag"; \
	  else \
	    echo "FAIL $$tag" | tee -a $$log; \
	  fi' | sort -k2 | tee $(RESULTS)/top_summary.txt; \
	echo "$$(grep -c ^PASS $(RESULTS)/top_summary.txt) passed, $$(grep -c ^FAIL $(RESULTS)/top_summary.txt) failed"
