`verilator_config

// Coverage is measured on the RTL, so the testbench and the bound checks are not instrumented
coverage_off -file "*dv/*"
coverage_off -file "*formal/*"
