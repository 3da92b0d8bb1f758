# Routing and timing figures of the routed block, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

# PARASITICS
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef

# ROUTING
# A signal net with two or more pins and no wire is counted as unrouted
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "unrouted net [$net getName]"
    }
  }
}
puts "pnr nets $nets"
puts "pnr unrouted $unrouted"
puts "pnr routed_check [expr {[design_is_routed] ? "pass" : "fail"}]"

# TIMING
# OpenSTA calls its analysis corners scenes and gives slack in seconds
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check path_delay} {setup max hold min} {
    report_checks -scenes $corner -path_delay $path_delay -group_path_count 3 \
      -fields {input_pin slew capacitance} -digits 1
    set slack [expr {[sta::worst_slack_scene $scene $path_delay] * 1e12}]
    puts [format "pnr %s %s %.1f" $check $corner $slack]
  }

  # Release of the asynchronous reset at every reset pin
  foreach {check path_delay} {recovery max removal min} {
    report_checks -scenes $corner -path_delay $path_delay -to [all_registers -async_pins] \
      -group_path_count 3 -fields {input_pin slew capacitance} -digits 1
    set ends [find_timing_paths -scenes $corner -path_delay $path_delay -to [all_registers -async_pins] \
      -group_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts "pnr $check $corner none"
    } else {
      puts [format "pnr %s %s %.1f" $check $corner [expr {[[lindex $ends 0] slack] * 1e12}]]
    }
  }
}
report_tns -digits 1
report_check_types -max_slew -max_capacitance -max_fanout -violators
report_design_area
