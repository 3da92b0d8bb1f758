# Reduced sizes for place and route, otherwise the synthesis settings of the chip build
include $(BLSU_ROOT)/syn/config.mk

export VERILOG_DEFINES = -D BLSU_REDUCED

# The reduced block still has about 212,000 cells, so placement runs without the timing-driven
# passes and repair skips its last-gasp round to keep a run within about two hours on two cores
export GPL_TIMING_DRIVEN = 0
export SKIP_LAST_GASP = 1
