# 390.625 MHz, the 25GBASE-R block rate; library time unit is the picosecond
set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [get_ports {rx_block_i* rx_block_valid_i* m_axis_tready
  s_axi_awvalid s_axi_awaddr* s_axi_awprot* s_axi_wvalid s_axi_wdata* s_axi_wstrb*
  s_axi_bready s_axi_arvalid s_axi_araddr* s_axi_arprot* s_axi_rready}]

# the SerDes and the host side launch from the same clock
set_input_delay -clock clk -max 500 $data_inputs
set_input_delay -clock clk -min 50 $data_inputs
set_output_delay -clock clk -max 500 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# the reset input only feeds the synchronizer's asynchronous clears
set_false_path -from [get_ports rst_ni]
