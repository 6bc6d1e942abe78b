# reduced build at the engine clock; library time unit is the picosecond
set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]

# serdes lanes
set serdes_inputs [get_ports {rx_block_i* rx_block_valid_i*}]
set serdes_outputs [get_ports {rx_slip_o* tx_block_o*}]

# host registers
set axil_inputs [get_ports {s_axi_awvalid s_axi_awaddr* s_axi_awprot* s_axi_wvalid
  s_axi_wdata* s_axi_wstrb* s_axi_bready s_axi_arvalid s_axi_araddr* s_axi_arprot*
  s_axi_rready}]
set axil_outputs [get_ports {s_axi_awready s_axi_wready s_axi_bvalid s_axi_bresp*
  s_axi_arready s_axi_rvalid s_axi_rdata* s_axi_rresp*}]

# reports and interrupt
set axis_inputs [get_ports {m_axis_tready}]
set axis_outputs [get_ports {m_axis_tvalid m_axis_tdata* m_axis_tkeep* m_axis_tlast irq_o}]

# The serdes and the host launch and capture on the same clock. An input
# changes no earlier than min_arrival after the edge, and an output must hold
# as long after the edge, which is a negative minimum output delay.
set min_arrival 50
foreach ports [list $serdes_inputs $axil_inputs $axis_inputs] {
  set_input_delay -clock clk -max 500 $ports
  set_input_delay -clock clk -min $min_arrival $ports
}
foreach ports [list $serdes_outputs $axil_outputs $axis_outputs] {
  set_output_delay -clock clk -max 500 $ports
  set_output_delay -clock clk -min [expr {-$min_arrival}] $ports
}

# the reset input is asynchronous and reaches only the clears of the reset
# synchronizer, whose two stages time its release, so it is not timed
set_input_delay -clock clk -max 500 [get_ports rst_ni]
set_input_delay -clock clk -min $min_arrival [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
