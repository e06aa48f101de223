# Unit proofs. Every task must end in PASS, and an undecided or missing one fails.
ROOT   := ../..
BUILD  ?= $(ROOT)/build/formal
OUT    := $(abspath $(BUILD))
JOBS   ?= 2
# Longest first, so that a parallel run ends soon after its slowest proof
TASKS  := act_window bnk_state bnk_rank act_spacing act_reach pred secded fifo_depth3 fifo_depth4 arb

.PHONY: all run $(TASKS) clean

all:
	@mkdir -p $(OUT)
	-@$(MAKE) --no-print-directory -j$(JOBS) run
	@fail=0; for task in $(TASKS); do \
	  result=$$(cut -d' ' -f1 $(OUT)/$$task/status 2>/dev/null); \
	  echo "$${result:-FAIL} $$task"; [ "$$result" = PASS ] || fail=1; \
	done; exit $$fail

run: $(TASKS)

# One sby task each, named <directory>_<task> or after a directory without tasks. A failing
# task still leaves its status for the summary.
$(TASKS):
	@dir=$(firstword $(subst _, ,$@)); task=$(word 2,$(subst _, ,$@)); \
	rm -rf $(OUT)/$@; cd $$dir && { /usr/bin/time -f "%e s" -o $(OUT)/$@.time \
	  sby -f --prefix $(OUT)/$$dir $$dir.sby $$task > $(OUT)/$@.log 2>&1 || true; }; \
	echo "$$(cut -d' ' -f1 $(OUT)/$@/status 2>/dev/null || echo FAIL) $@ in $$(cat $(OUT)/$@.time)"

clean:
	rm -rf $(OUT)
