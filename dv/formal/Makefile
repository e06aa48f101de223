# Unit proofs. Every task must end in PASS, and an undecided or missing one fails.
ROOT   := ../..
BUILD  ?= $(ROOT)/build/formal
OUT    := $(abspath $(BUILD))
PROOFS := arb fifo secded pred bnk act
TASKS  := arb fifo_depth3 fifo_depth4 secded pred bnk_state bnk_rank act_window act_spacing

.PHONY: all $(PROOFS) clean

all: $(PROOFS)
	@fail=0; for task in $(TASKS); do \
	  result=$$(cut -d' ' -f1 $(OUT)/$$task/status 2>/dev/null); \
	  echo "$${result:-FAIL} $$task"; [ "$$result" = PASS ] || fail=1; \
	done; exit $$fail

# A failing task still leaves its status for the summary
$(PROOFS):
	@mkdir -p $(OUT) && rm -rf $(OUT)/$@ $(OUT)/$@_*
	-cd $@ && sby -f --prefix $(OUT)/$@ $@.sby > $(OUT)/$@.log 2>&1

clean:
	rm -rf $(OUT)
