# 400 MHz, ASAP7 times in picoseconds
set clk_period 2500

# Logic outside the block takes 20 percent of the cycle on every port path
set io_max [expr {$clk_period * 0.2}]

# The fastest outside path is a register's clock-to-output or a short wire into one, about 50 ps
set io_min 50

create_clock -name core_clock -period $clk_period [get_ports clk_i]

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# The reset is asynchronous on assertion and released on a clock edge outside the block
set_false_path -from [get_ports rst_ni]
