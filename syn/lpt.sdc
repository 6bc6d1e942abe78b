# 390.625 MHz, the 25GBASE-R block rate; library time unit is the picosecond
set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [get_ports {rx_block_i* rx_block_valid_i* m_axis_tready
  s_axi_awvalid s_axi_awaddr* s_axi_awprot* s_axi_wvalid s_axi_wdata* s_axi_wstrb*
  s_axi_bready s_axi_arvalid s_axi_araddr* s_axi_arprot* s_axi_rready}]

# The SerDes and the host side launch and capture on the same clock. An input
# changes no earlier than min_arrival after the edge, and an output must hold
# as long after the edge, which is a negative minimum output delay.
set min_arrival 50
set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min $min_arrival $data_inputs
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min [expr {-$min_arrival}] [all_outputs]

# the reset input only feeds the synchronizer's asynchronous clears
set_false_path -from [get_ports rst_ni]
