# basis filter alone, at the engine clock; library time unit is the picosecond
set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]

# least arrival of every port, held by an output as a negative minimum delay
set min_arrival 50

set data_inputs [get_ports {obs_i* vbus_i* vsb_i* reg_req_i*}]
set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min $min_arrival $data_inputs
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min [expr {-$min_arrival}] [all_outputs]

# the reset comes from the synchronizer of lpt_top, and its recovery is timed
# in the layout of the filter's block, so this estimate leaves it out
set_false_path -from [get_ports rst_ni]
