# Pipersville-DMC build and check targets

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
JOBS      ?= 4
export TMPDIR ?= /tmp

TOP_F  := rtl/pv_top.f
RESULTS := $(BUILD)/results
SUMMARY  = scripts/summary.sh $(RESULTS) doc/known_issues.rst

.PHONY: all ci lint test elab formal model mutants mutants-ci synth pnr gls gls-flat clean summary

all: lint test elab

# CI: every step leaves a log that ends in PASS or FAIL, then one summary line. Each stage adds its
# wall-clock and processor times to ci_times.txt, because the processor time is what sets the run's
# length on a machine with fewer cores. A check that is not yet in CI joins it as a step of its own
# through CI_MORE, for example make ci CI_MORE="coverage formal".
CI_MORE ?=
CI_TIMES = $(BUILD)/ci_times.txt

# Every log that CI must leave; one that is missing counts as a failure
CI_LOGS = lint elab mutants_runner $(CI_MORE) $(patsubst unit-run_%,unit_%,$(subst .,_,$(UNIT_RUNS))) $(DEPTH_LOGS)

ci:
	rm -rf $(RESULTS) $(CI_TIMES) && mkdir -p $(RESULTS)
	-$(MAKE) -j 4 --no-print-directory ci-lint ci-elab ci-unit ci-depths ci-top
	-$(MAKE) --no-print-directory mutants-ci $(addprefix ci-step.,$(CI_MORE))
	@for log in $(CI_LOGS) $$(awk 'NF { print "top_" $$1 "_s" $$2 }' $(TB_LIST)); do \
	  [ -f $(RESULTS)/$$log.log ] || printf 'did not run\nFAIL\n' > $(RESULTS)/$$log.log; \
	done
	@cat $(CI_TIMES)
	$(SUMMARY)

.PHONY: ci-lint ci-elab ci-unit ci-depths ci-top
ci-lint:
	$(call step,lint,$(MAKE) lint)
ci-elab:
	$(call step,elab,$(MAKE) elab)
ci-step.%:
	$(call step,$*,$(MAKE) $*)
ci-unit:
	-$(call timed,unit_build,$(MAKE) --no-print-directory -k -j 2 unit-build)
	$(call timed,unit_tests,$(MAKE) --no-print-directory test-unit)
ci-depths:
	$(call timed,depths,$(MAKE) --no-print-directory test-depths)

# A top-level bench that does not build leaves every top-level test a FAIL log of its own
ci-top:
	-$(call timed,top_build,$(MAKE) --no-print-directory tb-build > $(BUILD)/tb_build.log 2>&1)
	-$(call timed,top_tests,$(MAKE) --no-print-directory test-top > $(BUILD)/test_top.out 2>&1)
	grep -E '^(PASS|FAIL) ' $(BUILD)/test_top.out

timed = mkdir -p $(BUILD) && command time -a -o $(CI_TIMES) -f "$(1) %e s wall, %U s user, %S s system" sh -c '$(2)'
step = $(call timed,$(1),( $(2) ) > $(RESULTS)/$(1).log 2>&1 && echo PASS >> $(RESULTS)/$(1).log \
	|| echo FAIL >> $(RESULTS)/$(1).log)

# LINT
# slang runs its default warning set as errors. Verilator -Wall covers unused and width checks;
# its waivers are in rtl/lint.vlt and inline in the RTL, each with its reason.
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(TOP_F) --top-module pv_top
	$(SLANG) -f $(TOP_F) --top pv_top -q -Werror

# ELABORATION CHECKS
elab:
	mkdir -p $(BUILD)
	$(YOSYS) -q -l $(BUILD)/elab.log -s syn/elab.ys

# TESTS
include dv/tests.mk
include dv/unit/unit.mk
include dv/coverage.mk

test: test-unit test-top
	$(SUMMARY)

summary:
	$(SUMMARY)

# One top-level test for a mutant run: mutant-test-top_<test>_s<seed>, with the plusargs of its list line.
# A wall-clock time-out is reported apart from a failing test, because it is never a kill. MUTANT_ARGS
# picks the row of a copy that holds several.
mutant-test-top_%:
	@mkdir -p $(BUILD); name=$$(echo $* | sed 's/_s[0-9]*$$//'); seed=$$(echo $* | sed 's/.*_s//'); \
	args=$$(awk -v t=$$name -v s=$$seed '$$1 == t && $$2 == s { for (i = 3; i <= NF; i++) print $$i }' $(TB_LIST)); \
	if ! $(MAKE) --no-print-directory tb-build > $(BUILD)/mutant_tb_build.log 2>&1; then \
	  echo MUTANT-BUILD-ERROR; exit 1; \
	fi; \
	timeout -k 10 $(TB_TIMEOUT) $(TB_BIN) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed \
	  +verilator+rand+reset+2 $$args $(MUTANT_ARGS) > $(BUILD)/mutant_test.log 2>&1; status=$$?; \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	  echo MUTANT-TIMEOUT; exit 1; \
	elif [ $$status -eq 0 ] && grep -q '^PASS' $(BUILD)/mutant_test.log; then \
	  echo "PASS top_$*"; \
	else \
	  echo "FAIL top_$*"; exit 1; \
	fi

# UNIT PROOFS
formal:
	$(MAKE) -C dv/formal BUILD=$(abspath $(BUILD))/formal

# ORDERING MODELS, OUTSIDE CI
model:
	$(MAKE) -k -C model

# MUTANTS
# Every row of the table: each bench is built once, in a copy that holds all of its rows, and each
# row's test picks its own row. Proof rows run their equivalence proof instead of a test.
MUTANT_JOBS ?= $(shell n=$(JOBS); [ $$n -gt 4 ] && n=4; echo $$n)

mutants:
	python3 scripts/mutants.py run --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --results $(RESULTS) \
	  --jobs $(MUTANT_JOBS) --build-jobs 2

mutants-ci:
	$(call timed,mutants,$(MAKE) --no-print-directory mutants)

# SYNTHESIS AND LAYOUT, OUTSIDE CI
synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/syn

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/syn

# GATE-LEVEL CHECKS, OUTSIDE CI
# make gls NETLIST=<mapped netlist of pv_top>. With GLS_UNIT=<unit> the netlist holds that unit alone,
# which then runs in the X check under its own harness and stands in for its RTL in the smoke test.
NETLIST     ?=
GLS_UNIT    ?= pv_top
GLS_BUILD   ?= $(BUILD)/gls
GLS_TIMEOUT ?= 7200
GLS_PLATFORM = $(FLOW_HOME)/platforms/asap7
GLS_CELL_DIR = $(GLS_PLATFORM)/verilog/stdcell
GLS_CELLS    = $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*RVT*.v)
GLS_FLOPS    = $(GLS_CELL_DIR)/dff.v dv/gls/pv_gls_flops.v
GLS_PARTS    = $(GLS_BUILD)/parts
GLS_FLAT     = $(GLS_BUILD)/netlist_flat.v
GLS_HARNESS  = pv_gls_xcheck_$(GLS_UNIT:pv_%=%)
GLS_RTL      = $(if $(filter pv_top,$(GLS_UNIT)),,$(filter-out rtl/$(GLS_UNIT).v rtl/$(GLS_UNIT)_%.v,$(TB_RTL)))
GLS_NEEDS    = { test -f "$(NETLIST)" || { echo "no netlist at NETLIST=$(NETLIST)"; exit 1; }; \
               test -n "$(firstword $(GLS_CELLS))" || { echo "no ASAP7 cell models under FLOW_HOME"; exit 1; }; }
gls_step     = ( $(GLS_NEEDS) && $(2) ) > $(RESULTS)/$(1).log 2>&1 && echo PASS >> $(RESULTS)/$(1).log \
               || echo FAIL >> $(RESULTS)/$(1).log
gls_timed    = command time -o $(GLS_BUILD)/$(1).time -f "$(1) %e s wall, %U s user, %S s system, %M KB peak"

# Units that pv_top's netlist keeps once, under a name with its instance path. They take their RTL
# names back, so that their checkers bind, as these two connect to the unit's ports only. Every
# other checker looks inside a unit, and pv_top_checker reads nets that the netlist splits into bits.
GLS_NAMED    = pv_bnk pv_bst
GLS_CHK_ALL  = $(filter %.sv,$(shell cat $(TB_CHK_F)))
GLS_CHK      = $(if $(filter pv_top,$(GLS_UNIT)),$(addprefix dv/checkers/,$(addsuffix _chk.sv,$(GLS_NAMED))), \
               $(filter-out dv/checkers/$(GLS_UNIT)_chk.sv,$(GLS_CHK_ALL)) dv/tb/pv_top_checker.sv)

# The netlist leaves unused outputs of its modules unconnected, which the smoke build waives (PINMISSING).
# Verilator runs apart from the C++ compile, because with --build it keeps its memory (9 GB for pv_top)
# through the compile.
gls:
	mkdir -p $(GLS_BUILD) $(RESULTS) && rm -f $(RESULTS)/gls_xcheck.log $(RESULTS)/gls_smoke.log $(GLS_BUILD)/*.time $(GLS_BUILD)/*.out
	$(call gls_step,gls_xcheck,$(call gls_timed,xcheck_compile) iverilog -g2012 -o $(GLS_BUILD)/xcheck.vvp \
	  -s $(GLS_HARNESS) dv/gls/$(GLS_HARNESS).sv dv/gls/pv_gls_regfile.v $(GLS_CELLS) $(NETLIST) \
	  && $(call gls_timed,xcheck_run) timeout $(GLS_TIMEOUT) vvp -n $(GLS_BUILD)/xcheck.vvp > $(GLS_BUILD)/xcheck.out; \
	  cat $(GLS_BUILD)/xcheck.out; grep -qx PASS $(GLS_BUILD)/xcheck.out)
	$(call gls_step,gls_smoke,{ $(call gls_timed,flatten) $(MAKE) --no-print-directory gls-flat > $(GLS_BUILD)/flatten.log 2>&1 \
	  || { echo "netlist did not flatten (see $(GLS_BUILD)/flatten.log)"; exit 1; }; } \
	  && { $(call gls_timed,smoke_verilate) $(VERILATOR) $(filter-out --binary,$(TB_FLAGS)) --cc --exe --main \
	  -Mdir $(GLS_BUILD)/obj -DPV_GLS -DPV_ASAP7_MACROS -Wno-PINMISSING +incdir+rtl/include +incdir+dv/checkers \
	  $(GLS_RTL) dv/gls/pv_gls_regfile.v $(GLS_FLAT) $(GLS_CHK) $(filter-out dv/tb/pv_top_checker.sv,$(TB_SRC)) \
	  > $(GLS_BUILD)/build.log 2>&1 && $(call gls_timed,smoke_compile) $(MAKE) -C $(GLS_BUILD)/obj -f Vtb_top.mk \
	  -j $(JOBS) OPT_SLOW=-O0 OPT_FAST=$(TB_OPT_FAST) >> $(GLS_BUILD)/build.log 2>&1 \
	  || { echo "bench did not build (see $(GLS_BUILD)/build.log)"; exit 1; }; } \
	  && $(call gls_timed,smoke_run) timeout $(GLS_TIMEOUT) $(GLS_BUILD)/obj/Vtb_top +TEST=smoke +SEED=1 \
	  +verilator+seed+1 +verilator+rand+reset+2 > $(GLS_BUILD)/smoke.out; \
	  cat $(GLS_BUILD)/smoke.out; grep -q '^PASS' $(GLS_BUILD)/smoke.out)
	cat $(GLS_BUILD)/*.time
	! tail -q -n 1 $(RESULTS)/gls_xcheck.log $(RESULTS)/gls_smoke.log | grep -x FAIL

# The smoke test builds the netlist as plain gates and flops, which Verilator takes far faster than a
# million cell instances. Each module of the netlist is rewritten on its own to bound Yosys' memory.
gls-flat:
	rm -rf $(GLS_PARTS) && mkdir -p $(GLS_PARTS)
	awk -v dir=$(GLS_PARTS) '{ print > (dir "/" part+0 ".v") } /^endmodule/ { close(dir "/" part+0 ".v"); part++ }' $(NETLIST)
	PLATFORM_DIR=$(GLS_PLATFORM) GLS_FLOPS="$(GLS_FLOPS)" GLS_CELL_LIB=$(GLS_PARTS)/cells.il \
	  $(YOSYS) -q -l $(GLS_PARTS)/cells.log -c dv/gls/pv_gls_flat.tcl
	ls $(GLS_PARTS)/*.v | xargs -P $(JOBS) -I {} env PLATFORM_DIR=$(GLS_PLATFORM) GLS_CELL_LIB=$(GLS_PARTS)/cells.il \
	  GLS_PART={} GLS_OUT={}.flat $(YOSYS) -q -l {}.log -c dv/gls/pv_gls_flat.tcl
	cat $(GLS_PARTS)/*.flat | sed -E 's/\\($(subst $(eval) ,|,$(GLS_NAMED)))\$$[^ ]+ /\1 /g' > $(GLS_FLAT)

clean:
	rm -rf $(BUILD)
