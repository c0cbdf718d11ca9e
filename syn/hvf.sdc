# times in ps, the unit of the asap7 cell libraries
set clk_period 2353
set input_max [expr {0.40 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.40 * $clk_period}]
set output_min 0

create_clock -name clk -period $clk_period [get_ports clk]

# ports
set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $inputs
set_input_delay -min $input_min -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# rst_n asserts asynchronously and is released through hvf_reset_sync, so no
# path starts at the port
set_false_path -from [get_ports rst_n]
