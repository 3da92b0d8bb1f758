# GATE-LEVEL SIMULATION of the whole reduced block's synthesized netlist (outside CI)
GLS_BUILD ?= $(or $(BUILD),build)/gls
GLS_WORK ?= /tmp/blsu-gls
GLS_NETLIST ?= $(GLS_WORK)/results/asap7/blsu/base/1_2_yosys.v
GLS_JOBS ?= $(JOBS)
GLS_TEST ?= csb_order 1 +verilator+rand+reset+2 +verilator+seed+36
GLS_TIMEOUT ?= 1800
GLS_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_COMB_MODELS := $(addprefix $(GLS_CELLS)/asap7sc7p5t_,AO_RVT_TT_201020.v OA_RVT_TT_201020.v \
  SIMPLE_RVT_TT_201020.v INVBUF_RVT_TT_201020.v)
GLS_MODELS := $(GLS_COMB_MODELS) $(GLS_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GLS_BIN := $(GLS_BUILD)/tb_sim
GLS_TB_FILES := $(GLS_BUILD)/tb.f $(GLS_BUILD)/tb_top.sv

# The testbench of the RTL runs against the netlist, with the library's combinational models
# and two-state flip-flops, at the reduced sizes the netlist was built with
GLS_VFLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -j $(GLS_JOBS) \
  --x-assign unique --x-initial unique --timescale 1ps/1ps --top-module tb_top \
  +define+BLSU_REDUCED +define+BLSU_GLS +incdir+rtl +incdir+dv/gls \
  -CFLAGS "-I$(CURDIR)/dv/model" -Mdir $(GLS_BUILD)/obj -o tb_sim

# The netlist's C++ is compiled at -O0 throughout, which costs simulation speed but keeps
# gcc's time and memory on the largest files within reach
GLS_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

.PHONY: gls gls-synth gls-build gls-test gls-reset

gls: gls-reset gls-test

gls-synth:
	$(MAKE) --no-print-directory synth-unit UNIT=$(TOP) REDUCED=1 UNIT_WORK=$(GLS_WORK)

$(GLS_NETLIST):
	@echo "gls: no netlist at $@, run make gls-synth" >&2; exit 1

gls-build: $(GLS_BIN)

# The testbench's top is copied with the fair-share tests swapped for dv/gls/gls_fair.svh
$(GLS_TB_FILES): dv/tb/tb.f dv/tb/tb_top.sv
	@mkdir -p $(GLS_BUILD)
	sed 's|dv/tb/tb_top.sv|$(GLS_BUILD)/tb_top.sv|' dv/tb/tb.f > $(GLS_BUILD)/tb.f
	sed 's|`include "tb_tests_fair.svh"|`include "gls_fair.svh"|' dv/tb/tb_top.sv > $(GLS_BUILD)/tb_top.sv
	grep -q '$(GLS_BUILD)/tb_top.sv' $(GLS_BUILD)/tb.f
	grep -q 'gls_fair.svh' $(GLS_BUILD)/tb_top.sv

$(GLS_BIN): $(GLS_NETLIST) dv/gls/asap7_seq_verilator.v dv/gls/gls_fair.svh $(GLS_TB_FILES) $(TB_SOURCES) rtl/blsu_pkg.sv
	$(TB_VERILATOR) $(GLS_VFLAGS) rtl/blsu_pkg.sv $(GLS_NETLIST) $(GLS_COMB_MODELS) dv/gls/asap7_seq_verilator.v \
	  -f $(GLS_BUILD)/tb.f $(CURDIR)/dv/model/blsu_ref.c $(CURDIR)/dv/model/blsu_iss_trace.c $(CURDIR)/dv/model/blsu_rvwmo.c
	$(MAKE) -C $(GLS_BUILD)/obj -f Vtb_top.mk $(GLS_OPT) -j$(GLS_JOBS)
	cp $(GLS_BUILD)/obj/tb_sim $@

gls-test: $(GLS_BIN)
	@mkdir -p $(GLS_BUILD)/logs
	echo "$(GLS_TEST)" > $(GLS_BUILD)/gls_tests.txt
	$(TB_PYTHON) dv/scripts/run_tests.py --binary $(GLS_BIN) --jobs 1 --timeout $(GLS_TIMEOUT) \
	  --logs $(GLS_BUILD)/logs $(GLS_BUILD)/gls_tests.txt

# Icarus starts every register at X and runs the library's own models, UDP tables included.
# A second run without reset must see unknown outputs, which shows that the check can fail.
gls-reset:
	@test -f $(GLS_NETLIST) || { echo "gls-reset: no netlist at $(GLS_NETLIST), run make gls-synth" >&2; exit 1; }
	@mkdir -p $(GLS_BUILD)
	$(TB_PYTHON) dv/gls/reset_tb.py $(GLS_NETLIST) $(GLS_BUILD)/tb_gls_reset.v
	iverilog -g2012 -o $(GLS_BUILD)/tb_gls_reset -s tb_gls_reset $(GLS_BUILD)/tb_gls_reset.v \
	  $(GLS_NETLIST) $(GLS_MODELS)
	vvp -n $(GLS_BUILD)/tb_gls_reset | tee $(GLS_BUILD)/gls_reset.log
	@grep -q '^reset-tb: PASS$$' $(GLS_BUILD)/gls_reset.log
	vvp -n $(GLS_BUILD)/tb_gls_reset +skip_reset > $(GLS_BUILD)/gls_reset_skipped.log
	@grep -q '^reset-tb: FAIL' $(GLS_BUILD)/gls_reset_skipped.log
	@! grep -q '^reset-tb: PASS$$' $(GLS_BUILD)/gls_reset_skipped.log
	@echo "gls-reset: every control output is known after reset, and unknown without it"
