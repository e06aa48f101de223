# UNIT TESTBENCHES
BUILD     ?= build
RESULTS   ?= $(BUILD)/results
VERILATOR ?= verilator

UNIT_BUILD   ?= $(BUILD)/unit
UNIT_TIMEOUT ?= 300
UNIT_SEED    ?= 1
UNIT_TBS     := que rdp sch bst pred pwr

# Sources of each testbench
UNIT_COMMON := $(shell sed -n '/^[^+]/p' rtl/pv_common.f 2>/dev/null)
UNIT_RTL_que := $(wildcard rtl/pv_msk*.v) $(wildcard rtl/pv_que*.v) dv/checkers/pv_msk_chk.sv \
                dv/checkers/pv_pred_chk.sv dv/checkers/pv_que_chk.sv
UNIT_RTL_rdp := $(wildcard rtl/pv_rdp*.v)
UNIT_RTL_sch := $(wildcard rtl/pv_sch*.v) rtl/pv_bnk.v rtl/pv_act.v rtl/pv_bst.v
UNIT_RTL_bst := rtl/pv_bst.v
UNIT_RTL_pred := rtl/pv_msk_pred.v rtl/pv_msk_hist.v dv/checkers/pv_pred_chk.sv
UNIT_RTL_pwr := rtl/pv_pwr_ref.v

# Bound checkers of the units each bench holds
UNIT_CHK_sch := dv/checkers/pv_sch_chk.sv dv/checkers/pv_bnk_chk.sv dv/checkers/pv_act_chk.sv \
                dv/checkers/pv_bst_chk.sv
UNIT_CHK_bst := dv/checkers/pv_bst_chk.sv
UNIT_CHK_rdp := dv/checkers/pv_rdp_chk.sv
UNIT_CHK_pwr := dv/checkers/pv_pwr_chk.sv

# Tests of each testbench, run with +TEST=name +SEED=$(UNIT_SEED)
UNIT_TESTS_que := read_write_order raw_full_and_partial war_same_cycle merge_into_picked \
                  rmw_fill_vs_merge rmw_fill_vs_reuse copy_vs_merge_and_reuse one_entry_per_line \
                  scrub_vs_newer_write scrub_reread_bad scrub_join_in_flight pred_beside_write join_target_picked \
                  join_on_predicted rq_last_entry pick_dropped random_traffic join_after_out \
                  merge_after_out merge_every_cycle view_word_races
UNIT_TESTS_rdp := decode_corrected decode_double_and_poison line_assembly_by_mask cpl_latency \
                  slot_cap_stalled_ports missing_beat_fails_reads copy_vs_dram_returns random_traffic \
                  bursts_in_one_cycle dram_words_dropped undemanded_bad_words burst_backlog_of_two
UNIT_TESTS_sch := timing_random open_sector_random fullrow_pre_mask issue_gates act_window_full_masks \
                  age_capped_read_under_writes wide_act_behind_narrow seq_read_bandwidth \
                  sector_act_rate pred_open_words pred_pre_union pred_fullrow pred_random \
                  widen_with_act act_after_pre class_order two_ranks_starving pick_model_random \
                  bank_status_races self_refresh_queued act_applied_once latch_keeps_row \
                  rank_switch_phases act_behind_col_phase3 rmw_and_capped_write_under_reads \
                  update_stop_both_queues capped_turns guard_either_mode tier_masks \
                  capped_rows_one_bank unlatched_act_hits join_widens_past_open \
                  merge_widens_past_open pair_phase_order pair_window_full pair_capped_alone \
                  latch_other_row guard_write_held capped_unlatched_row \
                  capped_row_widened open_sector_capped_write guard_faw_lowered capped_after_open
UNIT_TESTS_bst := random_stream random_timing turnaround_and_rank_switch one_beat_bursts ahead_exact
UNIT_TESTS_pred := lookup training decay lookup_vs_training back_to_back pred_en_off random_traffic
UNIT_TESTS_pwr := busy_postpones idle_pulls_in owed_after_busy all_busy_gap pd_short_wait pd_long_wait \
                  staggered_init ref_off_claim pd_requests_at_entry pd_idle_raised sr_ack_after_txs \
                  sr_exit_tcke txs_raised_in_exit claim_random

# Plusargs of single tests, as <bench>.<test>=<plusarg>
UNIT_ARGS := sch.timing_random=+SCH_DROP_LIMIT_PCT=1

unit_args = $$(for arg in $(UNIT_ARGS); do case $$arg in $(1).$(2)=*) echo $${arg\#*=};; esac; done)

# The benches unpack wide buses into fields on purpose, and include the whole configuration.
# UNOPTFLAT only slows the simulation (coverage builds raise it on the beat aligner of pv_rdp).
UNIT_WAIVERS := -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-UNUSEDPARAM -Wno-UNUSEDSIGNAL \
                -Wno-CASEINCOMPLETE -Wno-PINCONNECTEMPTY -Wno-UNOPTFLAT

# Bench loops stay rolled, which keeps the generated C++ small enough to compile quickly.
# The mutant copies compile the fast path at -O0 (UNIT_OPT_FAST), as the top-level copies do.
UNIT_OBJCACHE := $(shell command -v ccache 2>/dev/null)
UNIT_OPT_FAST ?= -O1
UNIT_FLAGS = --binary --timing --assert --timescale 1ns/1ps -j 2 --unroll-count 8 --x-assign unique \
             --output-split 20000 -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=$(UNIT_OPT_FAST) OBJCACHE=$(UNIT_OBJCACHE)" \
             --x-initial unique $(UNIT_WAIVERS) +incdir+rtl/include +incdir+dv/checkers

unit_bin = $(UNIT_BUILD)/$(1)/Vtb_$(1)

# Build one bench; the log keeps the compiler output for the FAIL logs
define unit_build_rule
$(call unit_bin,$(1)): dv/unit/$(1)/tb_$(1).sv $$(UNIT_RTL_$(1)) $$(UNIT_CHK_$(1)) $$(UNIT_COMMON)
	@mkdir -p $(UNIT_BUILD)/$(1)
	$(VERILATOR) $(UNIT_FLAGS) --top-module tb_$(1) -Mdir $(UNIT_BUILD)/$(1)/obj -o ../Vtb_$(1) \
	  $$(UNIT_COMMON) $$(UNIT_RTL_$(1)) $$(UNIT_CHK_$(1)) dv/unit/$(1)/tb_$(1).sv \
	  > $(UNIT_BUILD)/$(1)/build.log 2>&1 \
	  || { cat $(UNIT_BUILD)/$(1)/build.log; rm -f $$@; exit 1; }
endef
$(foreach tb,$(UNIT_TBS),$(eval $(call unit_build_rule,$(tb))))

# The sch bench keeps its rule tests in an include file
$(call unit_bin,sch): $(wildcard dv/unit/sch/*.svh)

.PHONY: test-unit unit-build

UNIT_RUNS := $(foreach tb,$(UNIT_TBS),$(addprefix unit-run.$(tb).,$(UNIT_TESTS_$(tb))))

# Benches are built first, two at a time, then the tests run four at a time
test-unit:
	@mkdir -p $(RESULTS)
	-@$(MAKE) --no-print-directory -k -j 2 unit-build
	@$(MAKE) --no-print-directory -j 4 $(UNIT_RUNS)

unit-build: $(foreach tb,$(UNIT_TBS),unit-build.$(tb))

unit-build.%:
	@mkdir -p $(UNIT_BUILD)/$*
	@$(MAKE) --no-print-directory $(call unit_bin,$*) > $(UNIT_BUILD)/$*/make.log 2>&1 \
	  && echo "built tb_$*" || { echo "build of tb_$* failed"; exit 1; }

# A coverage run names one data file per test
UNIT_COV_ARGS = $(if $(COV_DAT),+verilator+coverage+file+$(COV_DAT)/unit_$${tb}_$$test.dat)

# Every test leaves a log ending in PASS or FAIL, a build failure included. unit_run_test takes the
# build folder and the log name, with tb and test set in the shell.
unit_run_test = log=$(RESULTS)/$(2).log; bin=$(1)/$$tb/Vtb_$$tb; \
	if [ ! -x $$bin ]; then \
	  { echo "build of tb_$$tb failed"; cat $(1)/$$tb/make.log 2>/dev/null; echo FAIL; } > $$log; \
	  echo "FAIL $(2)"; \
	elif timeout $(UNIT_TIMEOUT) $$bin +TEST=$$test +SEED=$(UNIT_SEED) $(call unit_args,$$tb,$$test) \
	       +verilator+quiet $(UNIT_COV_ARGS) > $$log 2>&1 \
	     && grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log; then \
	  echo PASS >> $$log; echo "PASS $(2)"; \
	else \
	  [ $$? -eq 124 ] && echo "wall-clock time-out after $(UNIT_TIMEOUT) s" >> $$log; \
	  echo FAIL >> $$log; echo "FAIL $(2)"; \
	fi

unit-run.%:
	@mkdir -p $(RESULTS); tb=$(word 1,$(subst ., ,$*)); test=$(word 2,$(subst ., ,$*)); \
	$(call unit_run_test,$(UNIT_BUILD),unit_$${tb}_$$test)

# One test of one bench for a mutant run: mutant-test-unit_<bench>_<test>. MUTANT_ARGS picks the row
# of a copy that holds several.
mutant-test-unit_%:
	@tb=$(firstword $(subst _, ,$*)); test=$(patsubst $(firstword $(subst _, ,$*))_%,%,$*); \
	mkdir -p $(UNIT_BUILD)/$$tb; \
	if ! $(MAKE) --no-print-directory $(UNIT_BUILD)/$$tb/Vtb_$$tb > $(UNIT_BUILD)/$$tb/make.log 2>&1; then \
	  echo MUTANT-BUILD-ERROR; exit 1; \
	fi; \
	log=$(BUILD)/mutant_test.log; \
	timeout -k 10 $(UNIT_TIMEOUT) $(UNIT_BUILD)/$$tb/Vtb_$$tb +TEST=$$test +SEED=$(UNIT_SEED) \
	  $(call unit_args,$$tb,$$test) +verilator+quiet $(MUTANT_ARGS) > $$log 2>&1; status=$$?; \
	if [ $$status -eq 124 ] || [ $$status -eq 137 ]; then \
	  echo MUTANT-TIMEOUT; exit 1; \
	elif [ $$status -eq 0 ] && grep -q '^PASS' $$log && ! grep -q '^FAIL' $$log; then \
	  echo "PASS unit_$*"; \
	else \
	  echo "FAIL unit_$*"; exit 1; \
	fi

# LAYOUT DEPTHS
# pv_que, pv_rdp and pv_sch are laid out at the depths of their PNR_PARAMS_<unit> lines in
# syn/Makefile. Each is linted there as a top, and its bench is rebuilt in a folder of its own with
# the same parameters, which the benches name as the units do. A missing line fails every step.
DEPTH_TBS   := que rdp sch
DEPTH_BUILD ?= $(BUILD)/unit_depths

depth_params = $(shell sed -n 's/[[:space:]]*\#.*//; s/^PNR_PARAMS_pv_$(1)[[:space:]]*[:?]*=[[:space:]]*//p' \
               syn/Makefile | tail -n 1)
$(foreach tb,$(DEPTH_TBS),$(eval DEPTH_PARAMS_$(tb) := $(call depth_params,$(tb))))

depth_need = { test -n "$(DEPTH_PARAMS_$(1))" || { echo "syn/Makefile has no PNR_PARAMS_pv_$(1) line"; false; }; }

# Tests that need the product's depths
# Twice the full-row ACT rate needs the choice of rows that a full 64-entry read queue gives
DEPTH_SKIP += sch.sector_act_rate
# Waits for 48 queued reads, more than the small read queue holds
DEPTH_SKIP += sch.guard_either_mode
# The reads that fit the small queue have all issued before the stop rises
DEPTH_SKIP += sch.update_stop_both_queues

DEPTH_RUNS := $(filter-out $(addprefix depth-run.,$(DEPTH_SKIP)), \
              $(foreach tb,$(DEPTH_TBS),$(addprefix depth-run.$(tb).,$(UNIT_TESTS_$(tb)))))
DEPTH_LOGS  = $(addprefix depth_lint_pv_,$(DEPTH_TBS)) $(subst .,_,$(patsubst depth-run.%,depth_%,$(DEPTH_RUNS)))

# The bench is rebuilt when its depths change, and only then
define depth_build_rule
$(DEPTH_BUILD)/$(1)/params: FORCE
	@mkdir -p $$(@D); echo '$$(DEPTH_PARAMS_$(1))' | cmp -s - $$@ || echo '$$(DEPTH_PARAMS_$(1))' > $$@

$(DEPTH_BUILD)/$(1)/Vtb_$(1): $(DEPTH_BUILD)/$(1)/params dv/unit/$(1)/tb_$(1).sv $$(UNIT_RTL_$(1)) \
                              $$(UNIT_CHK_$(1)) $$(UNIT_COMMON)
	@$$(call depth_need,$(1)) || { rm -f $$@; exit 1; }
	$(VERILATOR) $(UNIT_FLAGS) --top-module tb_$(1) $$(addprefix -G,$$(DEPTH_PARAMS_$(1))) \
	  -Mdir $(DEPTH_BUILD)/$(1)/obj -o ../Vtb_$(1) \
	  $$(UNIT_COMMON) $$(UNIT_RTL_$(1)) $$(UNIT_CHK_$(1)) dv/unit/$(1)/tb_$(1).sv \
	  > $(DEPTH_BUILD)/$(1)/build.log 2>&1 \
	  || { cat $(DEPTH_BUILD)/$(1)/build.log; rm -f $$@; exit 1; }
endef
$(foreach tb,$(DEPTH_TBS),$(eval $(call depth_build_rule,$(tb))))

$(DEPTH_BUILD)/sch/Vtb_sch: $(wildcard dv/unit/sch/*.svh)

.PHONY: test-depths FORCE
FORCE:

# Lint, then the benches two at a time, then the tests four at a time. Any FAIL log fails the target.
test-depths:
	@mkdir -p $(RESULTS)
	-@$(MAKE) --no-print-directory -k $(addprefix depth-lint.,$(DEPTH_TBS))
	-@$(MAKE) --no-print-directory -k -j 2 $(addprefix depth-build.,$(DEPTH_TBS))
	@$(MAKE) --no-print-directory -j 4 $(DEPTH_RUNS)
	@cd $(RESULTS) && for log in $(DEPTH_LOGS); do \
	  [ -f $$log.log ] || printf 'did not run\nFAIL\n' > $$log.log; \
	done; ! tail -q -n 1 $(addsuffix .log,$(DEPTH_LOGS)) | grep -qx FAIL

depth-lint.%:
	@mkdir -p $(RESULTS); log=$(RESULTS)/depth_lint_pv_$*.log; \
	{ $(call depth_need,$*) \
	  && $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(TOP_F) --top-module pv_$* $(addprefix -G,$(DEPTH_PARAMS_$*)) \
	  && $(SLANG) -f $(TOP_F) --top pv_$* $(addprefix -G,$(DEPTH_PARAMS_$*)) -q -Werror; } > $$log 2>&1 \
	  && { echo PASS >> $$log; echo "PASS depth_lint_pv_$*"; } \
	  || { echo FAIL >> $$log; echo "FAIL depth_lint_pv_$*"; exit 1; }

depth-build.%:
	@mkdir -p $(DEPTH_BUILD)/$*
	@$(MAKE) --no-print-directory $(DEPTH_BUILD)/$*/Vtb_$* > $(DEPTH_BUILD)/$*/make.log 2>&1 \
	  && echo "built tb_$* at $(DEPTH_PARAMS_$*)" || { echo "build of tb_$* at the layout depths failed"; exit 1; }

depth-run.%:
	@mkdir -p $(RESULTS); tb=$(word 1,$(subst ., ,$*)); test=$(word 2,$(subst ., ,$*)); \
	$(call unit_run_test,$(DEPTH_BUILD),depth_$${tb}_$$test)
