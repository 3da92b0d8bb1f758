SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= ../build/formal
export TMPDIR ?= /tmp

SBY ?= sby
VERILATOR ?= verilator
PROOF_TIMEOUT ?= 600

PROOFS := alloc csb miss
TASKS_alloc := prove cover
TASKS_csb := prove cover
TASKS_miss := bmc cover

.PHONY: all prove sim mutants clean $(PROOFS)

all: prove sim

# PROOFS
# A task passes only when SymbiYosys reports PASS. Fail, unknown, error and time-out
# all stop the run. The miss table is checked to a bounded depth only.
prove: $(PROOFS)

$(PROOFS): %: %.sby
	@mkdir -p $(BUILD)
	@for task in $(TASKS_$@); do \
	  rm -rf $(BUILD)/$@_$$task; \
	  status=0; \
	  timeout $(PROOF_TIMEOUT) $(SBY) -f -d $(BUILD)/$@_$$task $< $$task \
	    > $(BUILD)/$@_$$task.log 2>&1 || status=$$?; \
	  grep -E "summary:|DONE" $(BUILD)/$@_$$task.log | sed 's/^SBY *[0-9:]* //' || true; \
	  if [ $$status -ne 0 ] || [ ! -f $(BUILD)/$@_$$task/PASS ]; then \
	    echo "$@ $$task: FAILED (exit $$status)"; exit 1; \
	  fi; \
	  echo "$@ $$task: passed"; \
	done

# RANDOM RUNS
# The harnesses with both forms of their properties, under Verilator
SIM_FLAGS := --binary --timing --assert -Wall -Wno-fatal -I../rtl ../rtl/lint/waivers.vlt

ALLOC_SIM := ../rtl/blsu_pkg.sv ../rtl/blsu_find_first.sv ../rtl/blsu_popcount.sv \
  ../rtl/blsu_alloc_queue.sv alloc/blsu_alloc_queue_formal.sv alloc/blsu_alloc_queue_sva.sv \
  alloc/tb_blsu_alloc_queue_formal.sv
CSB_SIM := ../rtl/blsu_pkg.sv ../rtl/blsu_popcount.sv ../rtl/blsu_ownership.sv ../rtl/blsu_csb.sv \
  common/blsu_formal_mode.sv csb/blsu_csb_formal.sv csb/blsu_csb_sva.sv csb/tb_blsu_csb_formal.sv
MISS_SIM := ../rtl/blsu_pkg.sv ../rtl/blsu_popcount.sv ../rtl/blsu_find_first.sv \
  ../rtl/blsu_age_matrix.sv ../rtl/blsu_pick_oldest.sv ../rtl/blsu_miss.sv \
  common/blsu_formal_mode.sv miss/blsu_miss_formal.sv miss/blsu_miss_sva.sv \
  miss/tb_blsu_miss_formal.sv

SIMS := $(BUILD)/sim_alloc/Vtb_blsu_alloc_queue_formal $(BUILD)/sim_csb/Vtb_blsu_csb_formal \
  $(BUILD)/sim_miss/Vtb_blsu_miss_formal

sim: $(SIMS)
	@set -e; for binary in $(SIMS); do echo $$binary; $$binary; done

$(BUILD)/sim_alloc/Vtb_blsu_alloc_queue_formal: $(ALLOC_SIM)
$(BUILD)/sim_csb/Vtb_blsu_csb_formal: $(CSB_SIM)
$(BUILD)/sim_miss/Vtb_blsu_miss_formal: $(MISS_SIM)

# The top module is the binary's name without its V.
$(SIMS):
	@mkdir -p $(@D)
	$(VERILATOR) $(SIM_FLAGS) --top-module $(patsubst V%,%,$(@F)) \
	  -Mdir $(@D) -o $(@F) $^ > $(@D).log 2>&1

# BROKEN-LINE CHECKS (not part of all)
mutants:
	python3 mutants.py $(BUILD)

clean:
	rm -rf $(BUILD)
