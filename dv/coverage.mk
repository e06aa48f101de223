# COVERAGE
# Every top-level and unit test rebuilt with line, branch and user coverage in a build folder of
# its own. The top-level bench also compiles the covergroups of dv/tb/pv_top_cov.sv.
COV_BUILD      ?= $(BUILD)/cov
COV_BUILD_JOBS ?= $(JOBS)
VERILATOR_COVERAGE ?= verilator_coverage

# Instrumented code makes the default compile units, one a build job, of the top-level bench large
# enough to be killed for memory on a shared machine, so it is compiled in 16 smaller ones
COV_MAKE = $(MAKE) --no-print-directory VERILATOR="$(VERILATOR) --coverage-line --coverage-user --output-groups 16" \
           RESULTS=$(COV_BUILD)/results COV_DAT=$(abspath $(COV_BUILD))/dat \
           TB_BUILD=$(COV_BUILD)/tb TB_CHK_F=dv/tb/pv_top_cov.f UNIT_BUILD=$(COV_BUILD)/unit

.PHONY: coverage coverage-build

$(COV_BUILD)/tb/obj/Vtb_top: dv/tb/pv_top_cov.sv dv/tb/pv_top_cov.f

# The instrumented benches alone, so that a shared machine can build them in a build slot and run
# the tests outside it. make coverage then finds them up to date.
coverage-build:
	-$(COV_MAKE) JOBS=$(COV_BUILD_JOBS) tb-build
	$(COV_MAKE) -k -j $(shell n=$(COV_BUILD_JOBS); echo $$(( (n + 1) / 2 ))) unit-build

# A bench that does not build or run leaves no data, which fails the target after the summary
coverage:
	rm -rf $(COV_BUILD)/dat $(COV_BUILD)/results $(COV_BUILD)/annotate
	mkdir -p $(COV_BUILD)/dat $(COV_BUILD)/results
	-$(MAKE) --no-print-directory coverage-build
	-$(COV_MAKE) -j $(JOBS) $(UNIT_RUNS) | tee $(COV_BUILD)/unit_summary.txt
	-$(COV_MAKE) test-top
	$(VERILATOR_COVERAGE) --write $(COV_BUILD)/coverage.dat $(COV_BUILD)/dat/*.dat
	$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotate --annotate-all --annotate-min 1 $(COV_BUILD)/coverage.dat > /dev/null
	status=0; \
	python3 scripts/coverage.py $(COV_BUILD)/coverage.dat $(COV_BUILD)/annotate $(TB_RTL_F) \
	  dv/coverage_waivers.txt || status=1; \
	for bench in top $(addprefix unit_,$(UNIT_TBS)); do \
	  ls $(COV_BUILD)/dat/$${bench}_*.dat > /dev/null 2>&1 || { echo "FAIL no coverage data from $$bench"; status=1; }; \
	done; \
	exit $$status
