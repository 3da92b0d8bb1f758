# UNIT TESTBENCHES
UNIT_BUILD ?= $(or $(BUILD),build)/unit
# Built like the top-level testbench, with the test sequences at -O0 (see dv/tb/compile.mk)
UNIT_VFLAGS := --binary --assert --timing -Wno-fatal -Wno-lint -Wno-style -j 0 --output-groups 0 \
  --x-assign unique --x-initial unique -Irtl -MAKEFLAGS "$(TB_COMPILE) $(TB_OPT)"

UNIT_SRC_issue := rtl/blsu_pkg.sv rtl/blsu_popcount.sv rtl/blsu_pick_oldest.sv \
  rtl/blsu_age_matrix.sv rtl/blsu_issue.sv
UNIT_SRC_lq := rtl/blsu_pkg.sv rtl/blsu_popcount.sv rtl/blsu_pick_oldest.sv rtl/blsu_lq_wake.sv rtl/blsu_lq_entry.sv rtl/blsu_lq.sv
UNIT_SRC_sq := rtl/blsu_pkg.sv rtl/blsu_pick_oldest.sv rtl/blsu_popcount.sv \
  rtl/blsu_sq_entry.sv rtl/blsu_sq_forward.sv rtl/blsu_sq.sv
UNIT_SRC_storeset := rtl/blsu_pkg.sv rtl/blsu_storeset.sv
UNIT_SRC_atomic := rtl/blsu_pkg.sv rtl/blsu_ownership.sv rtl/blsu_atomic.sv
UNIT_NAMES := issue lq sq storeset atomic
UNIT_LIST := $(UNIT_BUILD)/units.txt

.PHONY: unit-build

unit-build: $(UNIT_NAMES:%=$(UNIT_BUILD)/%/sim) $(UNIT_LIST)

$(UNIT_BUILD)/%/sim: rtl/blsu_assert.svh dv/tb/compile.mk dv/unit/$$*/tb_blsu_$$*.sv $$(UNIT_SRC_$$*)
	@mkdir -p $(@D)
	$(VERILATOR) $(UNIT_VFLAGS) --top-module tb_blsu_$* -Mdir $(@D)/obj -o ../sim \
	  $(UNIT_SRC_$*) dv/unit/$*/tb_blsu_$*.sv

$(UNIT_LIST): dv/unit/unit.mk
	@mkdir -p $(@D)
	@printf 'unit %s $(UNIT_BUILD)/%s/sim 1\n' $(foreach name,$(UNIT_NAMES),$(name) $(name)) > $@
	@for seed in 3 4 6 9 10 11 14; do printf 'unit atomic $(UNIT_BUILD)/atomic/sim %s\n' $$seed >> $@; done
