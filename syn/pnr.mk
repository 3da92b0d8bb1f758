# Reduced sizes for place and route, otherwise the synthesis settings of the chip build.
# BLSU_UNIT names the unit of the run.
BLSU_REDUCED = 1
include $(BLSU_ROOT)/syn/config.mk

# To shorten a run on two cores, placement skips its timing-driven passes, repair skips its
# last-gasp round, and the stages write no metrics reports, since syn/pnr_report.tcl reports
# the routed block
export GPL_TIMING_DRIVEN = 0
export SKIP_LAST_GASP = 1
export SKIP_REPORT_METRICS = 1

# Hold is repaired before routing on estimated wires, so a small margin covers the extracted ones
export HOLD_SLACK_MARGIN = 10

# The allocation unit and the load pipes have more pins than two-track spacing fits around
# their small cores, so pins may sit on every track. The miss table keeps two-track spacing,
# because at one track its clock pin left two M5 spacing faults beside config pins that
# detailed routing could not clear.
PLACE_PINS_ARGS_blsu_miss :=
export PLACE_PINS_ARGS = $(if $(filter blsu_miss,$(BLSU_UNIT)),$(PLACE_PINS_ARGS_blsu_miss),-min_distance 1 -min_distance_in_tracks)
