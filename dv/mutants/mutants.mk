# MUTANTS
MUTANT_BUILD ?= $(or $(BUILD),build)/mutants
MUTANT_RTL = $(MUTANT_BUILD)/schemata/rtl
MUTANT_SIMS ?= $(UNIT_NAMES) tb

.PHONY: mutants mutant-sims

mutants:
	$(TB_PYTHON) dv/mutants/run.py --build $(MUTANT_BUILD) --jobs $(TB_JOBS) --timeout $(TB_TIMEOUT)

# Called by run.py once the schemata copy is written. The project's own testbench rules
# build from the copy, with the selector package ahead of the RTL and without coverage. The
# top-level build is the longest, so it is started first.
mutant-sims:
	$(MAKE) --no-print-directory -j$(JOBS) UNIT_BUILD=$(MUTANT_BUILD)/unit TB_BUILD=$(MUTANT_BUILD)/tb TB_COVERAGE= \
	  $(foreach name,$(UNIT_NAMES),UNIT_SRC_$(name)="$(MUTANT_RTL)/blsu_mutant_pkg.sv \
	    $(patsubst rtl/%,$(MUTANT_RTL)/%,$(UNIT_SRC_$(name)))") \
	  TB_RTL_ARGS="-f $(MUTANT_RTL)/blsu.f" \
	  TB_RTL_FILES="$(MUTANT_RTL)/blsu.f $(wildcard $(MUTANT_RTL)/*.sv)" \
	  $(if $(filter tb,$(MUTANT_SIMS)),tb-build) \
	  $(foreach name,$(filter $(UNIT_NAMES),$(MUTANT_SIMS)),$(MUTANT_BUILD)/unit/$(name)/sim)
