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

.PHONY: all ci lint test elab formal model mutants mutants-ci synth pnr clean summary

all: lint test elab

# CI: every step leaves a log that ends in PASS or FAIL, then one summary line. Each stage adds its
# wall-clock and processor times to ci_times.txt, because the processor time is what sets the run's
# length on a machine with fewer cores. A check that is not yet in CI joins it as a step of its own
# through CI_MORE, for example make ci CI_MORE="coverage formal".
CI_MORE ?=
CI_TIMES = $(BUILD)/ci_times.txt

# Every log that CI must leave; one that is missing counts as a failure
CI_LOGS = lint elab mutants_runner $(CI_MORE) $(patsubst unit-run_%,unit_%,$(subst .,_,$(UNIT_RUNS)))

ci:
	rm -rf $(RESULTS) $(CI_TIMES) && mkdir -p $(RESULTS)
	-$(MAKE) -j 4 --no-print-directory ci-lint ci-elab ci-unit ci-top
	-$(MAKE) --no-print-directory mutants-ci $(addprefix ci-step.,$(CI_MORE))
	@for log in $(CI_LOGS) $$(awk 'NF { print "top_" $$1 "_s" $$2 }' $(TB_LIST)); do \
	  [ -f $(RESULTS)/$$log.log ] || printf 'did not run\nFAIL\n' > $(RESULTS)/$$log.log; \
	done
	@cat $(CI_TIMES)
	$(SUMMARY)

.PHONY: ci-lint ci-elab ci-unit ci-top
ci-lint:
	$(call step,lint,$(MAKE) lint)
ci-elab:
	$(call step,elab,$(MAKE) elab)
ci-step.%:
	$(call step,$*,$(MAKE) $*)
ci-unit:
	-$(call timed,unit_build,$(MAKE) --no-print-directory -k -j 2 unit-build)
	$(call timed,unit_tests,$(MAKE) --no-print-directory test-unit)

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
# A wall-clock time-out is reported apart from a failing test, because it is never a kill.
mutant-test-top_%:
	@mkdir -p $(BUILD); name=$$(echo $* | sed 's/_s[0-9]*$$//'); seed=$$(echo $* | sed 's/.*_s//'); \
	args=$$(awk -v t=$$name -v s=$$seed '$$1 == t && $$2 == s { for (i = 3; i <= NF; i++) print $$i }' $(TB_LIST)); \
	if ! $(MAKE) --no-print-directory tb-build > $(BUILD)/mutant_tb_build.log 2>&1; then \
	  echo MUTANT-BUILD-ERROR; exit 1; \
	fi; \
	timeout -k 10 $(TB_TIMEOUT) $(TB_BIN) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed \
	  +verilator+rand+reset+2 $$args > $(BUILD)/mutant_test.log 2>&1; status=$$?; \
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
# The unmutated benches are built first, so every copy finds the objects of its unchanged files in the cache
mutants:
	-$(MAKE) --no-print-directory tb-build
	-$(MAKE) --no-print-directory -k -j 2 unit-build
	python3 scripts/mutants.py run --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --results $(RESULTS) \
	  --jobs $(MUTANT_JOBS)

# Each mutant copy verilates and compiles the whole design, so at most six run at once to stay within memory
MUTANT_JOBS ?= $(shell n=$(JOBS); [ $$n -gt 6 ] && n=6; echo $$n)

mutants-ci:
	$(call timed,mutants,python3 scripts/mutants.py run --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --results $(RESULTS) --ci \
	  --jobs $(MUTANT_JOBS))

# SYNTHESIS AND LAYOUT, OUTSIDE CI
synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/syn

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/syn

clean:
	rm -rf $(BUILD)
