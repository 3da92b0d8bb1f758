# PROGRAM TRACES
ISS_CASES := dv/tests/cases
ISS_BUILD ?= $(or $(BUILD),build)/iss

ISS_CC ?= riscv64-unknown-elf-gcc
ISS_QEMU ?= qemu-riscv64
ISS_PYTHON ?= python3
ISS_CFLAGS := -march=rv64imac -mabi=lp64 -O1 -static -nostdlib -nostartfiles -Wall -Werror

ISS_PROGRAMS := $(sort $(basename $(notdir $(wildcard $(ISS_CASES)/*.c))))
ISS_ELFS := $(ISS_PROGRAMS:%=$(ISS_BUILD)/%.elf)
ISS_TRACES := $(ISS_PROGRAMS:%=$(ISS_BUILD)/%.trace)

.PHONY: iss-traces iss-tools
.SECONDARY: $(ISS_ELFS)

iss-traces: $(ISS_TRACES)

# TOOL CHECK
iss-tools:
	@for tool in $(ISS_CC) $(ISS_QEMU) $(ISS_PYTHON); do \
	  command -v $$tool >/dev/null || { echo "iss: $$tool not found" >&2; exit 1; }; \
	done

# BUILD AND TRACE
$(ISS_BUILD)/%.elf: $(ISS_CASES)/%.c $(ISS_CASES)/start.S $(ISS_CASES)/cases.h | iss-tools
	@mkdir -p $(@D)
	$(ISS_CC) $(ISS_CFLAGS) -I$(ISS_CASES) -o $@ $(ISS_CASES)/start.S $<

$(ISS_BUILD)/%.trace: $(ISS_BUILD)/%.elf dv/scripts/iss_trace.py | iss-tools
	$(ISS_PYTHON) dv/scripts/iss_trace.py --qemu $(ISS_QEMU) $< $@
