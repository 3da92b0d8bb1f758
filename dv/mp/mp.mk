# TWO-LSU TESTBENCH
MP_BUILD ?= $(or $(BUILD),build)/mp
MP_BIN := $(MP_BUILD)/tb_mp_sim
MP_LIST := dv/tests/mp_tests.txt
MP_LITMUS := $(wildcard dv/tests/cases/litmus/*.litmus)
MP_SOURCES := dv/mp/tb_mp.f $(wildcard dv/mp/*.sv dv/mp/*.svh) $(TB_SOURCES)

# Built like the top-level testbench, with the test sequences at -O0 (see dv/tb/compile.mk)
MP_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j $(TB_JOBS) --output-groups 0 \
  --x-assign unique --x-initial unique --timescale 1ps/1ps --top-module tb_mp \
  -CFLAGS "-I$(CURDIR)/dv/model" -MAKEFLAGS "$(TB_COMPILE) $(TB_OPT)" -Mdir $(MP_BUILD)/obj -o tb_mp_sim

.PHONY: mp-build mp-list-check

mp-build: $(MP_BIN)

$(MP_BIN): $(TB_RTL_FILES) $(MP_SOURCES) dv/tb/compile.mk
	@mkdir -p $(MP_BUILD)
	$(TB_VERILATOR) $(MP_VFLAGS) $(TB_RTL_ARGS) -f dv/mp/tb_mp.f $(CURDIR)/dv/model/blsu_ref.c \
	  $(CURDIR)/dv/model/blsu_rvwmo.c
	cp $(MP_BUILD)/obj/tb_mp_sim $@

# Every litmus file must have a run in the list, so none is skipped without notice.
mp-list-check:
	@for file in $(MP_LITMUS); do \
	  grep -q "+litmus=$$file " $(MP_LIST) || { echo "$$file has no run in $(MP_LIST)"; exit 1; }; \
	done

tb-test: $(MP_BIN) mp-list-check
TB_RUN_ARGS += --mp-binary $(MP_BIN) $(MP_LIST)
