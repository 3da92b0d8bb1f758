# 400 MHz, ASAP7 times in picoseconds
set clk_period 2500

# Logic outside the block takes 20 percent of the cycle on every port path
set io_max [expr {$clk_period * 0.2}]

# The fastest outside path is a register's clock-to-output or a short wire into one, about 50 ps
set io_min 50

create_clock -name core_clock -period $clk_period [get_ports clk_i]

# The registers outside sit on the same clock tree, so port delays count from the clock's arrival
# at a register of our own. Once clocks are propagated, a delay from the ideal edge would ask
# every input path for the whole insertion delay as hold margin.
set io_reference [lindex [all_registers -clock_pins] 0]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock -reference_pin $io_reference $data_inputs
set_input_delay -min $io_min -clock core_clock -reference_pin $io_reference $data_inputs
set_output_delay -max $io_max -clock core_clock -reference_pin $io_reference [all_outputs]
set_output_delay -min $io_min -clock core_clock -reference_pin $io_reference [all_outputs]

# rst_ni is released on a clock edge outside the block, so it keeps the port delays above and its
# release is timed by the recovery and removal checks of every asynchronously reset register
