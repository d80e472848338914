# Kerry-ACL timing constraints, ASAP7 units (ps)

set clock_period 3125
set input_max 625
set input_min 50
set output_max 625
set output_min 0

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Every port but the clock has a separate minimum and maximum delay
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk_i -max $input_max $inputs
set_input_delay -clock clk_i -min $input_min $inputs
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]
