set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]

set input_max 1280
set input_min 50
set output_max 1280
set output_min -50

set_input_delay -clock clk -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk -min $input_min [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
