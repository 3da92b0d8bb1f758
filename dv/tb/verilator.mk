# TESTBENCH
TB_BUILD ?= $(or $(BUILD),build)/tb
TB_JOBS ?= $(shell nproc)
TB_TIMEOUT ?= 600
TB_VERILATOR ?= verilator
TB_PYTHON ?= python3

TB_RTL_ARGS := -f rtl/blsu.f
TB_RTL_FILES := rtl/blsu.f $(wildcard rtl/*.sv rtl/*.svh)
# Reference models and properties of the formal proofs, bound into their units
TB_CHECKS := formal/alloc/blsu_alloc_queue_sva.sv formal/csb/blsu_csb_sva.sv dv/tb/tb_bind.sv
TB_SOURCES := dv/tb/tb.f dv/tb/coverage.vlt $(TB_CHECKS) $(wildcard dv/tb/*.sv dv/tb/*.svh) dv/model/blsu_ref.c dv/model/blsu_ref.h dv/model/blsu_iss_trace.c \
  dv/model/blsu_rvwmo.c dv/model/blsu_rvwmo.h
TB_BIN := $(TB_BUILD)/tb_sim
TB_COVERAGE_DATA := $(TB_BUILD)/coverage

# Line and branch coverage and the cover properties of the RTL. Each run names its own
# data file (+verilator+coverage+file+), and the mutant builds clear this.
TB_COVERAGE ?= --coverage-line --coverage-user dv/tb/coverage.vlt

# Random initial state needs unique X values; +verilator+rand+reset+2 picks them at run time.
# Output groups stay off, because a group that takes in the test sequences is compiled
# at -O1 as a whole (see dv/tb/compile.mk).
TB_VFLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 0 --output-groups 0 \
  $(TB_COVERAGE) --x-assign unique --x-initial unique --timescale 1ps/1ps --top-module tb_top \
  -CFLAGS "-I$(CURDIR)/dv/model" -Mdir $(TB_BUILD)/obj -o tb_sim

# The runs spend their time in the per-cycle logic, so it stays at -O1 and only the
# run-once code is compiled at -O0.
TB_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TB_COMPILE := -f $(CURDIR)/dv/tb/compile.mk

.PHONY: tb-build tb-test

tb-build: $(TB_BIN)

$(TB_BIN): $(TB_RTL_FILES) $(TB_SOURCES) dv/tb/compile.mk
	@mkdir -p $(TB_BUILD)
	$(TB_VERILATOR) $(TB_VFLAGS) $(TB_RTL_ARGS) $(TB_CHECKS) -f dv/tb/tb.f \
	  $(CURDIR)/dv/model/blsu_ref.c $(CURDIR)/dv/model/blsu_iss_trace.c $(CURDIR)/dv/model/blsu_rvwmo.c
	$(MAKE) -C $(TB_BUILD)/obj -f Vtb_top.mk $(TB_COMPILE) $(TB_OPT) -j$(TB_JOBS)
	cp $(TB_BUILD)/obj/tb_sim $@

# One replay run per program trace, on one thread and on both. ISS_TRACES is
# read when this rule is parsed, so dv/iss/iss.mk must be included first.
$(TB_BUILD)/iss_tests.txt: $(ISS_TRACES)
	@mkdir -p $(TB_BUILD)
	@rm -f $@.tmp
	@touch $@.tmp
	@for trace in $(ISS_TRACES); do \
	  echo "iss_replay 1 +trace=$$trace +verilator+rand+reset+2 +verilator+seed+1" >> $@.tmp; \
	  echo "iss_replay 2 +trace=$$trace +dual +verilator+rand+reset+2 +verilator+seed+2" >> $@.tmp; \
	done
	@mv $@.tmp $@

# The interrupt sweep finds its traces through BLSU_ISS_DIR. Coverage data of an earlier
# run is removed first, so a merge reads only this run.
tb-test: tb-build $(TB_BUILD)/iss_tests.txt $(UNIT_LIST) $(MODEL_LIST)
	rm -rf $(TB_COVERAGE_DATA)
	BLSU_ISS_DIR=$(ISS_BUILD) $(TB_PYTHON) dv/scripts/run_tests.py --binary $(TB_BIN) --jobs $(TB_JOBS) \
	  --timeout $(TB_TIMEOUT) --known dv/tests/known_issues.txt --logs $(TB_BUILD)/logs \
	  $(if $(TB_COVERAGE),--coverage $(TB_COVERAGE_DATA)) \
	  $(UNIT_LIST) $(MODEL_LIST) dv/tests/tests.txt $(TB_BUILD)/iss_tests.txt $(TB_RUN_ARGS)
