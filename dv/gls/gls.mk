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
GLS_FLAT := $(GLS_BUILD)/netlist/blsu_top_flat.v
GLS_CELL_COPIES := $(addprefix $(GLS_BUILD)/cells/,AO.v OA.v SIMPLE.v INVBUF.v)
GLS_TB_FILES := $(GLS_BUILD)/tb.f $(GLS_BUILD)/tb_top.sv $(GLS_BUILD)/tb_tests_snoop_gls.svh
GLS_TIMES := $(GLS_BUILD)/gls_times.txt

# Verilator does not finish deciding how to inline the netlist's cells, one module instance each, so
# the build reads a copy in which every combinational cell output is one assignment, composed from
# the gates of the cell's model. The flip-flops stay cells, and the units keep their modules.
GLS_VFLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(GLS_JOBS) \
  --x-assign unique --x-initial unique --timescale 1ps/1ps --top-module tb_top --stats \
  +define+BLSU_REDUCED +define+BLSU_GLS +incdir+rtl +incdir+dv/gls +incdir+$(GLS_BUILD) \
  -CFLAGS "-I$(CURDIR)/dv/model" -o tb_sim

# The netlist's C++ is compiled at -O0 throughout, which costs simulation speed but keeps
# gcc's time and memory on the largest files within reach
GLS_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0

# One line per step, with its wall time in seconds
gls_time = start=$$(date +%s); $(2); echo "$(1) $$(( $$(date +%s) - start ))" >> $(GLS_TIMES)

.PHONY: gls gls-synth gls-flat gls-build gls-test gls-fault gls-reset gls-reset-sat

gls: gls-reset gls-test gls-fault

gls-synth:
	$(MAKE) --no-print-directory synth-unit UNIT=$(TOP) REDUCED=1 UNIT_WORK=$(GLS_WORK)

$(GLS_NETLIST):
	@echo "gls: no netlist at $@, run make gls-synth" >&2; exit 1

# CELL MODELS
# The specify blocks and the unused sequential tables at the end of each file are removed
$(GLS_BUILD)/cells/%.v: $(GLS_CELLS)/asap7sc7p5t_%_RVT_TT_201020.v
	@mkdir -p $(@D)
	sed '/^\s*specify\b/,/^\s*endspecify\b/d; /^\s*primitive\b/,/^\s*endprimitive\b/d' $< > $@
	! grep -qw 'specify\|primitive\|\$$setuphold' $@

# FLAT NETLIST
gls-flat: $(GLS_FLAT)

$(GLS_FLAT): $(GLS_NETLIST) $(GLS_CELL_COPIES) dv/gls/cell_assigns.py dv/gls/flat_check.py
	@mkdir -p $(@D)
	$(call gls_time,flatten,$(TB_PYTHON) dv/gls/cell_assigns.py $(GLS_NETLIST) $@ $(GLS_CELL_COPIES))
	$(TB_PYTHON) dv/gls/flat_check.py $(GLS_NETLIST) $@

gls-build: $(GLS_BIN)

# TESTBENCH COPY
# The fair-share and corner tests are swapped for dv/gls/gls_fair.svh and dv/gls/gls_corner.svh,
# and the snoop test that reads the LQ's violation request fails at once
$(GLS_TB_FILES): dv/tb/tb.f dv/tb/tb_top.sv dv/tb/tb_tests_snoop.svh
	@mkdir -p $(GLS_BUILD)
	sed 's|dv/tb/tb_top.sv|$(GLS_BUILD)/tb_top.sv|' dv/tb/tb.f > $(GLS_BUILD)/tb.f
	sed -e 's|`include "tb_tests_fair.svh"|`include "gls_fair.svh"|' -e 's|`include "tb_tests_corner.svh"|`include "gls_corner.svh"|' \
	  -e 's|`include "tb_tests_snoop.svh"|`include "tb_tests_snoop_gls.svh"|' dv/tb/tb_top.sv > $(GLS_BUILD)/tb_top.sv
	sed 's|^\( *\)if (u_dut\.u_lq\.violation_request\[thread\]) .*$$|\1fail("the netlist keeps no name for the LQ'"'"'s violation request");|' \
	  dv/tb/tb_tests_snoop.svh > $(GLS_BUILD)/tb_tests_snoop_gls.svh
	grep -q '$(GLS_BUILD)/tb_top.sv' $(GLS_BUILD)/tb.f
	test "$$(grep -c 'gls_fair.svh\|gls_corner.svh\|tb_tests_snoop_gls.svh' $(GLS_BUILD)/tb_top.sv)" = 3
	! grep -q 'u_dut\.' $(GLS_BUILD)/tb_tests_snoop_gls.svh

# $(1) netlist, $(2) object folder, $(3) binary, $(4) step name, $(5) command run before the compile
define gls_verilate
@mkdir -p $(2)
$(call gls_time,$(4)-verilate,$(TB_VERILATOR) $(GLS_VFLAGS) -Mdir $(2) rtl/blsu_pkg.sv $(1) dv/gls/asap7_seq_verilator.v \
  -f $(GLS_BUILD)/tb.f $(CURDIR)/dv/model/blsu_ref.c $(CURDIR)/dv/model/blsu_iss_trace.c $(CURDIR)/dv/model/blsu_rvwmo.c)
$(5)
$(call gls_time,$(4)-compile,$(MAKE) -C $(2) -f Vtb_top.mk $(GLS_OPT) -j$(GLS_JOBS))
cp $(2)/tb_sim $(3)
endef

$(GLS_BIN): $(GLS_FLAT) dv/gls/asap7_seq_verilator.v dv/gls/gls_fair.svh dv/gls/gls_corner.svh $(GLS_TB_FILES) $(TB_SOURCES) \
  rtl/blsu_pkg.sv
	$(call gls_verilate,$(GLS_FLAT),$(GLS_BUILD)/obj,$@,build)

gls-test: $(GLS_BIN)
	@mkdir -p $(GLS_BUILD)/logs
	rm -f $(GLS_BUILD)/logs/*.log
	echo "$(GLS_TEST)" > $(GLS_BUILD)/gls_tests.txt
	$(TB_PYTHON) dv/scripts/run_tests.py --binary $(GLS_BIN) --jobs 1 --timeout $(GLS_TIMEOUT) \
	  --logs $(GLS_BUILD)/logs $(GLS_BUILD)/gls_tests.txt

# PLANTED FAULT
# A scratch copy of the flat netlist has the gate on data bit 0 of the CSB's line write inverted.
# The same run on that copy must fail, which shows that the test's checks see the netlist.
GLS_FAULT_FLAT := $(GLS_BUILD)/fault/blsu_top_fault.v
GLS_FAULT_BIN := $(GLS_BUILD)/fault/tb_sim

$(GLS_FAULT_FLAT): $(GLS_FLAT) dv/gls/plant_fault.py
	@mkdir -p $(@D)
	$(TB_PYTHON) dv/gls/plant_fault.py $< $@ --module blsu_csb --port cache_wr_o --bit 64

# The objects of the clean build whose sources came out the same are taken over, so only the
# files that hold the inverted gate are compiled again
$(GLS_FAULT_BIN): $(GLS_FAULT_FLAT) $(GLS_BIN) dv/gls/reuse_objects.py
	$(call gls_verilate,$(GLS_FAULT_FLAT),$(GLS_BUILD)/fault/obj,$@,fault,$(TB_PYTHON) dv/gls/reuse_objects.py $(GLS_BUILD)/obj $(GLS_BUILD)/fault/obj)

gls-fault: $(GLS_FAULT_BIN)
	@mkdir -p $(GLS_BUILD)/fault/logs
	rm -f $(GLS_BUILD)/fault/logs/*.log
	echo "$(GLS_TEST)" > $(GLS_BUILD)/fault/gls_tests.txt
	! $(TB_PYTHON) dv/scripts/run_tests.py --binary $(GLS_FAULT_BIN) --jobs 1 --timeout $(GLS_TIMEOUT) \
	  --logs $(GLS_BUILD)/fault/logs $(GLS_BUILD)/fault/gls_tests.txt
	grep -h '^TEST FAILED' $(GLS_BUILD)/fault/logs/*.log
	@! grep -q '^TEST PASSED' $(GLS_BUILD)/fault/logs/*.log
	@echo "gls-fault: the run fails on the netlist with the planted fault"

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

# A SAT query on load pipe 1 of the flat netlist, with every other flop and input free, shows
# whether its TLB request is low while the pipe's P1 valid flops are, and can rise without them
gls-reset-sat: $(GLS_FLAT)
	$(TB_PYTHON) dv/gls/reset_sat.py $(GLS_FLAT) $(GLS_BUILD)/sat --module 'blsu_load_pipe$$blsu_top.g_load_pipe[1]' \
	  --output tlb_req_valid_o --flop p1_valid_q --flop p1_high_q --models dv/gls/asap7_seq_verilator.v --yosys $(YOSYS)
