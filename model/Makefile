RUMUR   ?= rumur
CC      ?= gcc
THREADS ?= 2
LIMIT   ?= 300
BUILD   ?= ../build
OUT     := $(BUILD)/model

MODELS := pv_order pv_insert

# The message model stops only on a stuck state, because its final state has
# no successor. The cycle model keeps a clock rule enabled, so any state whose
# every successor is itself counts as a deadlock there.
DEADLOCK_pv_order  := stuck
DEADLOCK_pv_insert := stuttering

.PHONY: all tools $(MODELS)

all: $(MODELS)

tools:
	@command -v $(RUMUR) >/dev/null 2>&1 || { \
	  SUDO=$$(command -v sudo >/dev/null 2>&1 && [ $$(id -u) -ne 0 ] && echo sudo); \
	  $$SUDO apt-get update && $$SUDO apt-get install -y rumur; }

$(OUT)/%.c: %.m | tools
	@mkdir -p $(OUT)
	$(RUMUR) --threads $(THREADS) --deadlock-detection $(DEADLOCK_$*) --output $@ $<

$(OUT)/%.bin: $(OUT)/%.c
	$(CC) -std=gnu11 -O2 -mcx16 -o $@ $< -lpthread

# A run passes only when the verifier finishes inside the limit with no error. The limit is
# processor time, LIMIT seconds per thread, so that the result does not follow the machine's load.
$(MODELS): %: $(OUT)/%.bin
	@log=$(OUT)/$*.log; ( ulimit -t $$(( $(LIMIT) * $(THREADS) )); exec $< ) > $$log 2>&1; status=$$?; \
	grep -E '^[[:space:]]+[0-9]+ states' $$log | sed 's/^[[:space:]]*/$*: /'; \
	if [ $$status -eq 152 ] || [ $$status -eq 137 ]; then \
	  echo "$*: FAIL, no result within $(LIMIT) s of processor time per thread"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $$log; then \
	  grep -A2 'error trace for' $$log | tail -1; echo "$*: FAIL, see $$log"; exit 1; fi; \
	echo "$*: PASS"
