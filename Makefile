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

.PHONY: all ci lint test elab model mutants mutants-ci synth pnr clean summary

all: lint test elab

# CI: every step leaves a log that ends in PASS or FAIL, then one summary line
ci:
	rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	-$(MAKE) -j 3 --no-print-directory ci-lint ci-elab ci-test
	-$(MAKE) --no-print-directory mutants-ci
	$(SUMMARY)

.PHONY: ci-lint ci-elab ci-test
ci-lint:
	$(call step,lint,$(MAKE) lint)
ci-elab:
	$(call step,elab,$(MAKE) elab)
ci-test:
	-$(MAKE) --no-print-directory test-unit
	-$(MAKE) --no-print-directory test-top > $(BUILD)/test_top.out 2>&1; grep -E '^(PASS|FAIL) ' $(BUILD)/test_top.out

step = ( $(2) ) > $(RESULTS)/$(1).log 2>&1 && echo PASS >> $(RESULTS)/$(1).log || echo FAIL >> $(RESULTS)/$(1).log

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

# One top-level test for a mutant run: mutant-test-top_<test>_s<seed>
mutant-test-top_%:
	@mkdir -p $(BUILD); name=$$(echo $* | sed 's/_s[0-9]*$$//'); seed=$$(echo $* | sed 's/.*_s//'); \
	if ! $(MAKE) --no-print-directory tb-build > $(BUILD)/mutant_tb_build.log 2>&1; then \
	  echo MUTANT-BUILD-ERROR; exit 1; \
	fi; \
	if timeout $(TB_TIMEOUT) $(TB_BIN) +TEST=$$name +SEED=$$seed +verilator+seed+$$seed \
	     +verilator+rand+reset+2 > $(BUILD)/mutant_test.log 2>&1 && grep -q '^PASS' $(BUILD)/mutant_test.log; then \
	  echo "PASS top_$*"; \
	else \
	  echo "FAIL top_$*"; exit 1; \
	fi

# ORDERING MODELS, OUTSIDE CI
model:
	$(MAKE) -C model

# MUTANTS
mutants:
	python3 scripts/mutants.py run --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --results $(RESULTS)

# Each mutant copy verilates and compiles the whole design, so at most six run at once to stay within memory
MUTANT_JOBS ?= $(shell n=$(JOBS); [ $$n -gt 6 ] && n=6; echo $$n)

mutants-ci:
	python3 scripts/mutants.py run --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --results $(RESULTS) --ci \
	  --jobs $(MUTANT_JOBS)

# SYNTHESIS AND LAYOUT, OUTSIDE CI
synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/syn

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/syn

clean:
	rm -rf $(BUILD)
