SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= build
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

RTL_F := rtl/blsu.f
RTL_SRC := $(shell grep -v '^+' $(RTL_F))
TOP := blsu_top

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

.PHONY: all lint lint-verilator lint-slang elab test coverage mutants model formal synth timing clean

all: lint elab test

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(RTL_F)
	@echo "lint-verilator: clean"

# Casts between index widths that coincide in the chip build stay for the reduced builds
lint-slang:
	$(SLANG) --top $(TOP) -f $(RTL_F) -Wextra -Wno-useless-cast -Werror
	@echo "lint-slang: clean"

# ELABORATION CHECKS
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

# TESTS
.SECONDEXPANSION:
include dv/iss/iss.mk
include dv/model/model.mk
include dv/tb/verilator.mk
include dv/unit/unit.mk
include dv/mutants/mutants.mk
include dv/mp/mp.mk

# Every simulator builds in parallel, the top-level testbench first since it takes longest,
# then every run goes through one runner
test:
	$(MAKE) --no-print-directory -j$(JOBS) tb-build mp-build unit-build model-build iss-traces
	$(MAKE) --no-print-directory tb-test

# Merges the coverage data that the top-level runs of make test wrote
coverage:
	$(TB_PYTHON) dv/scripts/coverage.py --data $(TB_COVERAGE_DATA) --out $(TB_BUILD)/coverage-report \
	  --exclude dv/tests/coverage_exclusions.txt --known dv/tests/known_issues.txt --plan doc/verification.rst

# PROOFS
formal:
	$(MAKE) -C formal -j$(JOBS) BUILD=$(abspath $(BUILD))/formal

# MODELS (outside CI)
model:
	$(MAKE) -C model

# Full-size synthesis with the OpenROAD flow, in a work folder outside the repository
SYNTH_WORK ?= /tmp/blsu-synth
SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk BLSU_ROOT=$(CURDIR) WORK_HOME=$(SYNTH_WORK)
SYNTH_NETLIST = $(SYNTH_WORK)/results/asap7/blsu/base/1_2_yosys.v

# One unit alone, with the settings and constraints of the block and the parameters blsu_top gives it
UNIT ?= blsu_issue
UNIT_PARAMS ?=
UNIT_WORK ?= /tmp/blsu-unit-$(UNIT)
UNIT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk BLSU_ROOT=$(CURDIR) WORK_HOME=$(UNIT_WORK) \
  BLSU_UNIT=$(UNIT) BLSU_UNIT_PARAMS="$(UNIT_PARAMS)" $(if $(REDUCED),BLSU_REDUCED=1)

.PHONY: synth-unit timing-unit

# Slow-corner setup report: $(1) work folder, $(2) flow command, $(3) top module, $(4) synthesis target
define setup_report
@test -f $(1)/results/asap7/blsu/base/1_2_yosys.v || { echo "$@: no netlist in $(1), run make $(4)" >&2; exit 1; }
cd $(1) && BLSU_LIBS="$$($(2) print-WC_NLDM_LIB_FILES | sed -n 's/^WC_NLDM_LIB_FILES: //p')" \
  BLSU_NETLIST=$(1)/results/asap7/blsu/base/1_2_yosys.v BLSU_TOP=$(3) BLSU_SDC=$(CURDIR)/syn/constraint.sdc \
  sta -exit $(CURDIR)/syn/timing.tcl | tee $(1)/timing.rpt
@grep -q '^worst slack' $(1)/timing.rpt || { echo "$@: no worst slack in $(1)/timing.rpt" >&2; exit 1; }
@grep -q '^tns' $(1)/timing.rpt || { echo "$@: no total negative slack in $(1)/timing.rpt" >&2; exit 1; }
@! grep -q '^Error' $(1)/timing.rpt || { echo "$@: OpenSTA reported an error" >&2; exit 1; }
endef

synth:
	mkdir -p $(SYNTH_WORK)
	cd $(SYNTH_WORK) && $(SYNTH_FLOW) NUM_CORES=$(JOBS) synth
	$(MAKE) --no-print-directory timing

timing:
	$(call setup_report,$(SYNTH_WORK),$(SYNTH_FLOW),$(TOP),synth)

synth-unit:
	mkdir -p $(UNIT_WORK)
	cd $(UNIT_WORK) && $(UNIT_FLOW) NUM_CORES=$(JOBS) synth
	$(MAKE) --no-print-directory timing-unit

timing-unit:
	$(call setup_report,$(UNIT_WORK),$(UNIT_FLOW),$(UNIT),synth-unit)

# PLACE AND ROUTE (outside CI), one run per unit at the reduced sizes of BLSU_REDUCED
PNR_WORK ?= /tmp/blsu-pnr
PNR_CORES ?= 2
PNR_PARALLEL ?= 3
PNR_RUNS ?= lq sq csb issue csr atomic storeset load_pipe0 load_pipe1 miss sta_pipe alloc
PNR_UNIT_load_pipe0 = blsu_load_pipe
PNR_UNIT_load_pipe1 = blsu_load_pipe
PNR_PARAMS_load_pipe1 = PipeIndex 1
# The flow's Makefile writes each stage's SDC without a rule of its own, so it runs serially
pnr_flow = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr.mk BLSU_ROOT=$(CURDIR) WORK_HOME=$(PNR_WORK)/$(1) NUM_CORES=$(PNR_CORES) \
  BLSU_UNIT=$(or $(PNR_UNIT_$(1)),blsu_$(1)) BLSU_UNIT_PARAMS="$(PNR_PARAMS_$(1))"

.PHONY: pnr pnr-report pnr-lint

pnr-lint:
	@mkdir -p $(BUILD)/elab
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) +define+BLSU_REDUCED rtl/lint/waivers.vlt -f $(RTL_F)
	$(SLANG) --top $(TOP) -D BLSU_REDUCED -f $(RTL_F) -Wextra -Wno-useless-cast -Werror
	sed 's/^read_slang -D SYNTHESIS /read_slang -D SYNTHESIS -D BLSU_REDUCED /' syn/elab.ys > $(BUILD)/elab/reduced.ys
	grep -q BLSU_REDUCED $(BUILD)/elab/reduced.ys
	$(YOSYS) -q -l $(BUILD)/elab/yosys_reduced.log -s $(BUILD)/elab/reduced.ys
	@echo "pnr-lint: the reduced build is lint clean and elaborates"

# Every run goes to its end before the report, which fails on any run that did not
pnr:
	$(MAKE) --no-print-directory -k -j$(PNR_PARALLEL) $(addprefix pnr-run-,$(PNR_RUNS)) || true
	$(MAKE) --no-print-directory pnr-report

pnr-run-%:
	mkdir -p $(PNR_WORK)/$*
	cd $(PNR_WORK)/$* && $(call pnr_flow,$*) route > $(PNR_WORK)/$*/flow.log 2>&1
	@echo "pnr-run-$*: routed"

pnr-report:
	-$(MAKE) --no-print-directory -k $(addprefix pnr-report-,$(PNR_RUNS))
	python3 syn/pnr_check.py --work $(PNR_WORK) $(PNR_RUNS) | tee $(PNR_WORK)/pnr_summary.txt

pnr-report-%:
	rm -f $(PNR_WORK)/$*/logs/asap7/blsu/base/pnr_report.log
	cd $(PNR_WORK)/$* && $(call pnr_flow,$*) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report \
	  > $(PNR_WORK)/$*/pnr_report.out 2>&1

include dv/gls/gls.mk

clean:
	rm -rf $(BUILD)
