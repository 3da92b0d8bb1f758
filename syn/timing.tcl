# Setup timing of the synthesized netlist at the slow corner, with ideal clocks and before placement
foreach lib $::env(BLSU_LIBS) {
  read_liberty $lib
}
read_verilog $::env(BLSU_NETLIST)
link_design $::env(BLSU_TOP)
read_sdc $::env(BLSU_SDC)

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -fields {input_pin} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
