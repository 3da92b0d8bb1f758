# Reduced sizes for place and route, otherwise the synthesis settings of the chip build
include $(BLSU_ROOT)/syn/config.mk

export VERILOG_DEFINES = -D BLSU_REDUCED

# The reduced block still has about 212,000 cells. To shorten a run on two cores, placement
# skips its timing-driven passes, repair skips its last-gasp round, and the stages write no
# metrics reports, since syn/pnr_report.tcl reports the routed block
export GPL_TIMING_DRIVEN = 0
export SKIP_LAST_GASP = 1
export SKIP_REPORT_METRICS = 1
