`timescale 1ns / 1ps

module tb_xstart;

  localparam real ClockPeriodNs = 2.560;
  localparam int unsigned NumLinks = 4;
  localparam int unsigned BlockW = 66;
  localparam int unsigned ResetCycles = 16;
  localparam int unsigned WatchCycles = 256;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;

  always #(ClockPeriodNs / 2) clk = ~clk;

  // inputs idle and known, outputs left to the design
  logic [NumLinks*BlockW-1:0] rx_block = '0;
  logic [NumLinks-1:0] rx_block_valid = '0;
  logic [NumLinks-1:0] rx_slip;
  logic [NumLinks*BlockW-1:0] tx_block;
  logic awready;
  logic wready;
  logic bvalid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic tvalid;
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic tlast;
  logic irq;

  lpt_top dut (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .rx_block_i      (rx_block),
      .rx_block_valid_i(rx_block_valid),
      .rx_slip_o       (rx_slip),
      .tx_block_o      (tx_block),
      .s_axi_awvalid   (1'b0),
      .s_axi_awready   (awready),
      .s_axi_awaddr    (20'h0),
      .s_axi_awprot    (3'h0),
      .s_axi_wvalid    (1'b0),
      .s_axi_wready    (wready),
      .s_axi_wdata     (32'h0),
      .s_axi_wstrb     (4'h0),
      .s_axi_bvalid    (bvalid),
      .s_axi_bready    (1'b1),
      .s_axi_bresp     (bresp),
      .s_axi_arvalid   (1'b0),
      .s_axi_arready   (arready),
      .s_axi_araddr    (20'h0),
      .s_axi_arprot    (3'h0),
      .s_axi_rvalid    (rvalid),
      .s_axi_rready    (1'b1),
      .s_axi_rdata     (rdata),
      .s_axi_rresp     (rresp),
      .m_axis_tvalid   (tvalid),
      .m_axis_tready   (1'b1),
      .m_axis_tdata    (tdata),
      .m_axis_tkeep    (tkeep),
      .m_axis_tlast    (tlast),
      .irq_o           (irq)
  );

  // cycles in which each output held an unknown bit after reset was released
  int unsigned unknown_cycles[string];
  int unsigned unknown_at_start = 0;

  task automatic count_start(logic [NumLinks*BlockW-1:0] value);
    if ($isunknown(value)) unknown_at_start++;
  endtask

  task automatic watch(string name, logic [NumLinks*BlockW-1:0] value);
    if (!unknown_cycles.exists(name)) unknown_cycles[name] = 0;
    if ($isunknown(value)) unknown_cycles[name]++;
  endtask

  task automatic sample_outputs();
    watch("rx_slip_o", rx_slip);
    watch("tx_block_o", tx_block);
    watch("s_axi_awready", awready);
    watch("s_axi_wready", wready);
    watch("s_axi_bvalid", bvalid);
    watch("s_axi_bresp", bresp);
    watch("s_axi_arready", arready);
    watch("s_axi_rvalid", rvalid);
    watch("s_axi_rdata", rdata);
    watch("s_axi_rresp", rresp);
    watch("m_axis_tvalid", tvalid);
    watch("m_axis_tdata", tdata);
    watch("m_axis_tkeep", tkeep);
    watch("m_axis_tlast", tlast);
    watch("irq_o", irq);
  endtask

  initial begin
    string path;
    int handle;

    if (!$value$plusargs("ports=%s", path)) $fatal(1, "no +ports=FILE given");

    // every register starts unknown, then the reset is asserted after time zero
    #(ClockPeriodNs * 0.1);
    count_start(rx_slip);
    count_start(tx_block);
    count_start({awready, wready, bvalid, arready, rvalid, tvalid, irq});
    #(ClockPeriodNs * 0.1) rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #(ClockPeriodNs * 0.2) rst_ni = 1'b1;

    repeat (WatchCycles) begin
      @(negedge clk);
      sample_outputs();
    end

    handle = $fopen(path, "w");
    if (handle == 0) $fatal(1, "cannot write %s", path);
    $fdisplay(handle, "# unknown_at_start %0d", unknown_at_start);
    foreach (unknown_cycles[name]) $fdisplay(handle, "%s %0d", name, unknown_cycles[name]);
    $fclose(handle);
    $display("xstart: %0d cycles watched after reset", WatchCycles);
    $finish;
  end

endmodule
