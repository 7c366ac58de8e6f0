# 400 MHz, times in picoseconds as the ASAP7 libraries use
set clock_period 2500
set input_max 1000
set input_min 50
set output_max 1000
set output_min 50

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# every port but the clock is synchronous to clk
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# the reset is unbuffered before placement, so only data pins are timed
set_false_path -from [get_ports rst_n]
