RUMUR ?= rumur
CC ?= cc
CFLAGS ?= -O2 -mcx16
LIMIT ?= 300
BUILD ?= ../build/model

MODELS := blsu_protocol blsu_pipeline

# The pipeline model ticks a clock in every state, so a cycle that changes nothing is a deadlock.
DEADLOCK_blsu_protocol := stuck
DEADLOCK_blsu_pipeline := stuttering

.PHONY: all clean $(MODELS)
.DELETE_ON_ERROR:
.SECONDARY:

all: $(MODELS)

$(MODELS): %: $(BUILD)/%.log

$(BUILD):
	mkdir -p $@

$(BUILD)/%.c: %.m | $(BUILD)
	$(RUMUR) --quiet --deadlock-detection $(DEADLOCK_$*) --output $@ $<

$(BUILD)/%: $(BUILD)/%.c
	$(CC) $(CFLAGS) -o $@ $< -lpthread

# A run past the limit or without a clean result fails.
$(BUILD)/%.log: $(BUILD)/%
	@echo "checking $*"
	@timeout $(LIMIT) $< > $@.run 2>&1; status=$$?; \
	grep -v 'states explored\|liveness constraints proved' $@.run | tail -n 30; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $@.run; then \
	  echo "$*: failed (exit status $$status)"; exit 1; fi
	@mv $@.run $@

clean:
	rm -rf $(BUILD)
