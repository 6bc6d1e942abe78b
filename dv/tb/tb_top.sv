`timescale 1ns / 1ps

module tb;
  import lpt_pkg::*;
  import lpt_tb_pkg::*;

  // build under test
`ifdef TB_REDUCED
  localparam cfg_t BaseCfg = ReducedCfg;
`else
  localparam cfg_t BaseCfg = DefaultCfg;
`endif
  localparam cfg_t Cfg = '{
`ifdef TB_NUM_INDICES
    NumIndices: `TB_NUM_INDICES,
`else
    NumIndices: BaseCfg.NumIndices,
`endif
`ifdef TB_NUM_CONSTITUENTS
    NumConstituents: `TB_NUM_CONSTITUENTS,
`else
    NumConstituents: BaseCfg.NumConstituents,
`endif
    NumSlots: BaseCfg.NumSlots,
    NumOrderEntries: BaseCfg.NumOrderEntries,
`ifdef TB_NUM_CONTRACTS
    NumContracts: `TB_NUM_CONTRACTS,
`else
    NumContracts: BaseCfg.NumContracts,
`endif
    NumRespEntries: BaseCfg.NumRespEntries,
    NumRespGroups: BaseCfg.NumRespGroups
  };

  localparam longint DefaultBudget = 200_000;

  // clock, reset, cycle count
  logic clk = 0;
  logic rst_ni = 1;
  longint cycle = 0;
  longint budget = DefaultBudget;
  longint reset_rise_cycle = -1;
  longint ready_cycle = -1;
  int edges_since_reset = 0;
  string test_name = "reset_only";
  longint unsigned seed = 1;

  always #(ClockPeriodNs / 2) clk = ~clk;

  // asserted after time zero, so that the asynchronous reset sees an edge
  initial #(ClockPeriodNs * 0.2) rst_ni = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_ni) edges_since_reset <= 0;
    else if (edges_since_reset < 1000) edges_since_reset <= edges_since_reset + 1;
  end

  // dut
  logic [NumLinks-1:0][65:0] rx_block;
  logic [NumLinks-1:0] rx_valid;
  logic [NumLinks-1:0] rx_slip;
  logic [NumLinks-1:0][65:0] tx_block;

  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [19:0] awaddr, araddr;
  logic [2:0] awprot, arprot;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;
  logic tvalid, tready, tlast;
  logic [63:0] tdata;
  logic [7:0] tkeep;
  logic irq;

`ifdef TB_NETLIST
  // a netlist is built for one configuration and takes no parameters
  lpt_top dut (
`else
  lpt_top #(
    .Cfg(Cfg)
  ) dut (
`endif
    .clk             (clk),
    .rst_ni          (rst_ni),
    .rx_block_i      (rx_block),
    .rx_block_valid_i(rx_valid),
    .rx_slip_o       (rx_slip),
    .tx_block_o      (tx_block),
    .s_axi_awvalid   (awvalid),
    .s_axi_awready   (awready),
    .s_axi_awaddr    (awaddr),
    .s_axi_awprot    (awprot),
    .s_axi_wvalid    (wvalid),
    .s_axi_wready    (wready),
    .s_axi_wdata     (wdata),
    .s_axi_wstrb     (wstrb),
    .s_axi_bvalid    (bvalid),
    .s_axi_bready    (bready),
    .s_axi_bresp     (bresp),
    .s_axi_arvalid   (arvalid),
    .s_axi_arready   (arready),
    .s_axi_araddr    (araddr),
    .s_axi_arprot    (arprot),
    .s_axi_rvalid    (rvalid),
    .s_axi_rready    (rready),
    .s_axi_rdata     (rdata),
    .s_axi_rresp     (rresp),
    .m_axis_tvalid   (tvalid),
    .m_axis_tready   (tready),
    .m_axis_tdata    (tdata),
    .m_axis_tkeep    (tkeep),
    .m_axis_tlast    (tlast),
    .irq_o           (irq)
  );

`ifndef TB_NETLIST
  // cover points of the test plan, which read nets that a flat netlist does not keep
  lpt_tb_cover u_cover ();
`endif

  // host side
  lpt_tb_axil_master u_axil (
    .clk    (clk),
    .rst_ni (rst_ni),
    .awvalid(awvalid),
    .awready(awready),
    .awaddr (awaddr),
    .awprot (awprot),
    .wvalid (wvalid),
    .wready (wready),
    .wdata  (wdata),
    .wstrb  (wstrb),
    .bvalid (bvalid),
    .bready (bready),
    .bresp  (bresp),
    .arvalid(arvalid),
    .arready(arready),
    .araddr (araddr),
    .arprot (arprot),
    .rvalid (rvalid),
    .rready (rready),
    .rdata  (rdata),
    .rresp  (rresp)
  );

  lpt_tb_axis_monitor u_axis (
    .clk   (clk),
    .rst_ni(rst_ni),
    .tvalid(tvalid),
    .tready(tready),
    .tdata (tdata),
    .tkeep (tkeep),
    .tlast (tlast)
  );

  // serdes models, driven half a cycle after the edge
  lpt_tb_serdes serdes[NumLinks];
  bit serdes_on[NumLinks];
  bit slip_seen[NumLinks];
  longint unsigned blocks_sent[NumLinks];
  lpt_tb_rng serdes_noise = new(64'h0D0E);

  initial begin
    rx_block = '0;
    rx_valid = '0;
  end

  always @(negedge clk) begin
    model_inputs_before_blocks();
    for (int p = 0; p < NumLinks; p++) begin
      logic [65:0] value;
      bit valid;
      if (serdes_on[p] && serdes[p] != null) begin
        serdes[p].step(cycle, slip_seen[p], value, valid);
        rx_block[p] = value;
        rx_valid[p] = valid;
        if (valid) begin
          blocks_sent[p]++;
          model_rx_block(p, value);
        end
      end else begin
        rx_valid[p] = 0;
        rx_block[p] = {serdes_noise.next(), serdes_noise.word32()};
      end
      slip_seen[p] = 0;
    end
  end

  longint unsigned slips_seen[NumLinks];

  // counted from the second edge, as the reset checks below
  always @(posedge clk) begin
    for (int p = 0; p < NumLinks; p++)
      if (cycle > 0 && rx_slip[p] === 1'b1) begin
        slip_seen[p] = 1;
        slips_seen[p]++;
      end
  end

  // tx monitors
  lpt_tb_tx_decoder tx_decoder[NumLinks];
  int pcap_fd;
  int pcap_port3_fd;
  // set by the tests that open session 1 or send host frames on port 3
  bit port3_used;
  longint unsigned port3_line_compared;
  int port3_line_errors;

  initial
    for (int p = 0; p < NumLinks; p++) tx_decoder[p] = new(p);

  always @(posedge clk) begin
    for (int p = 0; p < NumLinks; p++) begin
      int previous;
      longint unsigned idles;
      longint unsigned faults;
      previous = tx_decoder[p].frames.size();
      idles = tx_decoder[p].idle_blocks;
      faults = tx_decoder[p].remote_fault_blocks;
      tx_decoder[p].step(cycle, tx_block[p]);
      if (p == FutPort && tx_decoder[p].frames.size() != previous) begin
        pcap_record(pcap_fd, tx_decoder[p].frames[previous]);
        model_order(tx_decoder[p].frames[previous]);
      end
      if (p == OrderPort1) begin
        if (tx_decoder[p].frames.size() != previous) begin
          pcap_port3_record(tx_decoder[p].frames[previous]);
          model_port3_frame(tx_decoder[p].frames[previous]);
        end
        if (tx_decoder[p].idle_blocks != idles) model_port3_line(1);
        else if (tx_decoder[p].remote_fault_blocks != faults) model_port3_line(2);
      end
    end
  end

  // Pins during and right after reset, from the second edge on. From random
  // register values the internal reset can start low, and the registers then
  // take their reset values only at the first edge.
  always @(posedge clk) if (cycle > 0) begin
    if (!rst_ni || edges_since_reset < 3) begin
      if (awready === 1'b1 || wready === 1'b1 || arready === 1'b1)
        fail($sformatf("axi-lite ready high %0d edges after reset at cycle %0d", edges_since_reset, cycle));
      if (bvalid === 1'b1 || rvalid === 1'b1)
        fail($sformatf("axi-lite response during reset at cycle %0d", cycle));
    end
    if (!rst_ni || ready_cycle < 0) begin
      if (tvalid !== 1'b0) fail($sformatf("m_axis_tvalid %b before ready at cycle %0d", tvalid, cycle));
      if (irq !== 1'b0) fail($sformatf("irq_o %b before ready at cycle %0d", irq, cycle));
    end
    if (!rst_ni) begin
      for (int p = 0; p < NumLinks; p++)
        if (tx_block[p] !== {56'h0, BtIdle, ShCtrl})
          fail($sformatf("tx_block_o[%0d] is %h in reset, not the unscrambled idle block", p, tx_block[p]));
    end
    if (rst_ni && edges_since_reset > 2) begin
      if ($isunknown({awready, wready, arready, bvalid, rvalid, tvalid, irq, rx_slip}))
        fail($sformatf("control output unknown at cycle %0d", cycle));
    end
  end

  // watchdog
  always @(posedge clk) begin
    if (cycle == budget) begin
      fail($sformatf("watchdog: test %s did not finish in %0d cycles", test_name, budget));
      finish_test();
    end
  end

  // reference model
`ifdef TB_MODEL
  import "DPI-C" function void lpt_model_reset_at(input longint cycle, input int num_indices,
                                                  input int num_constituents, input int num_contracts);
  import "DPI-C" function void lpt_model_ready(input longint cycle);
  import "DPI-C" function void lpt_model_rx_block(input longint cycle, input int port, input int sync_header,
                                                  input longint payload);
  import "DPI-C" function void lpt_model_host_write(input longint cycle, input int address, input int data);
  import "DPI-C" function void lpt_model_host_write_strobe(input longint cycle, input int address, input int data,
                                                           input int strobe);
  import "DPI-C" function void lpt_model_advance(input longint cycle);
  import "DPI-C" function int lpt_model_next_order(input longint now, output byte unsigned frame[2048],
                                                   output int length, output longint tx_cycle,
                                                   output int pad_beats, output int fcs_inverted);
  import "DPI-C" function int lpt_model_next_report(input longint now, output longint beats[16], output int count,
                                                    output longint at_cycle);
  import "DPI-C" function int lpt_model_next_event(input longint now, output longint beats[16], output int count,
                                                   output longint at_cycle);
  import "DPI-C" function int lpt_model_next_record(input longint now, input int record_type, output longint beats[16],
                                                    output int count, output longint at_cycle);
  import "DPI-C" function void lpt_model_axis_tready(input longint cycle, input int tready);
  import "DPI-C" function longint lpt_model_record_drops(input longint now, input int record_type);
  import "DPI-C" function longint lpt_model_drops(input int reports);
  import "DPI-C" function longint lpt_model_counter(input int id);
  import "DPI-C" function longint lpt_model_index_value(input int index, input int bank, input int word);
  import "DPI-C" function int lpt_model_errors();
  import "DPI-C" function string lpt_model_last_error();
`ifdef TB_MODEL
  import "DPI-C" function int lpt_model_next_tx(input longint now, input int port, output byte unsigned frame[2048],
                                                output int length, output longint tx_cycle, output int pad_beats,
                                                output int fcs_inverted, output int host);
  import "DPI-C" function int lpt_model_tx_line(input longint now, input int port);
`endif
  bit model_on = 1;
`else
  bit model_on = 0;
`endif
  // orders, reports and events are compared with the model only in tests that keep to its calling rules
  bit model_compare = 0;
  int model_orders_compared;
  int model_reports_compared;

  function automatic void model_rx_block(input int port, input logic [65:0] value);
`ifdef TB_MODEL
    if (model_on) lpt_model_rx_block(cycle, port, int'(value[1:0]), longint'(value[65:2]));
`endif
  endfunction

  // given in the cycle it names, because the model takes its calls in cycle order
  longint model_reset_cycle = -1;

  function automatic void model_reset(input longint released);
    model_reset_cycle = released;
  endfunction

  function automatic void model_ready(input longint at_cycle);
`ifdef TB_MODEL
    if (model_on) lpt_model_ready(at_cycle);
`endif
  endfunction

  // tready of the cycle that this edge ends, once the model of the current reset is running
  always @(posedge clk) begin
`ifdef TB_MODEL
    if (model_on && rst_ni && model_reset_cycle < 0) lpt_model_axis_tready(cycle, int'(tready === 1'b1));
`endif
  end

  // writes reach the model at their later handshake, before the blocks of the next cycle
  int model_write_cursor;

  function automatic void model_inputs_before_blocks();
`ifdef TB_MODEL
    if (!model_on) return;
    if (model_reset_cycle >= 0) begin
      if (cycle < model_reset_cycle) return;
      lpt_model_reset_at(model_reset_cycle, Cfg.NumIndices, Cfg.NumConstituents, Cfg.NumContracts);
      model_reset_cycle = -1;
      model_write_cursor = u_axil.completed_cycle.size();
    end
    while (model_write_cursor < u_axil.completed_cycle.size()) begin
      int k = model_write_cursor++;
      if (u_axil.completed_strb[k] == 4'hF)
        lpt_model_host_write(u_axil.completed_cycle[k], int'(u_axil.completed_addr[k]),
                             int'(u_axil.completed_data[k]));
      else
        lpt_model_host_write_strobe(u_axil.completed_cycle[k], int'(u_axil.completed_addr[k]),
                                    int'(u_axil.completed_data[k]), int'(u_axil.completed_strb[k]));
    end
    lpt_model_advance(cycle);
`endif
  endfunction

  function automatic void model_frame_compare(input lpt_tb_tx_frame f, input byte unsigned frame[2048],
                                              input int length, input longint tx_cycle, input int pad,
                                              input int inverted);
    string where = (f.port == FutPort) ? "order" : $sformatf("port %0d frame", f.port);
    if (tx_cycle != f.start_cycle)
      fail($sformatf("model: %s start in cycle %0d, predicted %0d", where, f.start_cycle, tx_cycle));
    if (length != f.data.size()) begin
      fail($sformatf("model: %s of %0d bytes, predicted %0d (pad %0d)", where, f.data.size(), length, pad));
      return;
    end
    for (int i = 0; i < length; i++)
      if (frame[i] != f.data[i]) begin
        fail($sformatf("model: %s byte %0d is %h, predicted %h", where, i, f.data[i], frame[i]));
        break;
      end
    if ((f.fcs == FcsInverted) != (inverted != 0))
      fail($sformatf("model: %s fcs %s, predicted inverted %0d", where, f.fcs.name(), inverted));
  endfunction

  function automatic void model_order(input lpt_tb_tx_frame f);
`ifdef TB_MODEL
    byte unsigned frame[2048];
    int length;
    longint tx_cycle;
    int pad;
    int inverted;
    if (!model_on || !model_compare) return;
    if (lpt_model_next_order(cycle, frame, length, tx_cycle, pad, inverted) == 0) begin
      fail($sformatf("model: order frame at cycle %0d not predicted", f.start_cycle));
      return;
    end
    model_orders_compared++;
    model_frame_compare(f, frame, length, tx_cycle, pad, inverted);
`endif
  endfunction

  // Port 3 sends only idle while session 1 is unused, whether or not a test compares with the model.
  function automatic void model_port3_frame(input lpt_tb_tx_frame f);
`ifdef TB_MODEL
    byte unsigned frame[2048];
    int length;
    longint tx_cycle;
    int pad;
    int inverted;
    int host;
`endif
    if (!port3_used) fail($sformatf("port 3 sent a frame at cycle %0d with session 1 unused", f.start_cycle));
`ifdef TB_MODEL
    if (!model_on || !model_compare) return;
`ifdef TB_MODEL
    if (lpt_model_next_tx(cycle, OrderPort1, frame, length, tx_cycle, pad, inverted, host) == 0) begin
      fail($sformatf("model: port 3 frame at cycle %0d not predicted", f.start_cycle));
      return;
    end
    model_orders_compared++;
    model_frame_compare(f, frame, length, tx_cycle, pad, inverted);
`else
    fail($sformatf("model: port 3 frame at cycle %0d, and this model has no port 3 prediction", f.start_cycle));
`endif
`endif
  endfunction

  // what port 3 sends between frames: 1 idle, 2 remote fault
  function automatic void model_port3_line(input int kind);
`ifdef TB_MODEL
    int expected;
    if (!model_on || !model_compare || model_reset_cycle >= 0 || ready_cycle < 0) return;
    expected = lpt_model_tx_line(cycle, OrderPort1);
    port3_line_compared++;
    if (expected == kind) return;
    // the first ten differences are reported and the rest only counted
    port3_line_errors++;
    if (port3_line_errors <= 10)
      fail($sformatf("model: port 3 sends %s in cycle %0d, predicted %0d", (kind == 1) ? "idle" : "remote fault",
                     cycle, expected));
`endif
  endfunction

  function automatic void model_record(input lpt_tb_axis_record r);
`ifdef TB_MODEL
    longint beats[16];
    int count;
    longint at_cycle;
    int found;
    if (!model_on || !model_compare) return;
    if (r.beats[0][7:0] == 8'h02) found = lpt_model_next_report(cycle, beats, count, at_cycle);
    else if (r.beats[0][7:0] inside {8'h03, 8'h04, 8'h05})
      found = lpt_model_next_record(cycle, int'(r.beats[0][7:0]), beats, count, at_cycle);
    else found = lpt_model_next_event(cycle, beats, count, at_cycle);
    if (found == 0) begin
      fail($sformatf("model: record of type %h at cycle %0d not predicted", r.beats[0][7:0], r.first_cycle));
      return;
    end
    model_reports_compared++;
    if (count != r.beats.size()) fail($sformatf("model: record of %0d beats, predicted %0d", r.beats.size(), count));
    for (int i = 0; i < count && i < r.beats.size(); i++)
      if (r.beats[i] != beats[i]) begin
        fail($sformatf("model: record type %h beat %0d is %h, predicted %h", r.beats[0][7:0], i, r.beats[i],
                       beats[i]));
        break;
      end
`endif
  endfunction

  // predictions never taken
  function automatic void model_final();
`ifdef TB_MODEL
    byte unsigned frame[2048];
    int length;
    longint tx_cycle;
    int pad;
    int inverted;
    if (!model_on || !model_compare) return;
    while (lpt_model_next_order(cycle + 1000000, frame, length, tx_cycle, pad, inverted) != 0)
      fail($sformatf("model: predicted order at cycle %0d never sent", tx_cycle));
`ifdef TB_MODEL
    begin
      int host;
      while (lpt_model_next_tx(cycle + 1000000, OrderPort1, frame, length, tx_cycle, pad, inverted, host) != 0)
        fail($sformatf("model: predicted port 3 frame at cycle %0d never sent", tx_cycle));
    end
    note($sformatf("model: port 3 line compared in %0d cycles", port3_line_compared));
    if (port3_line_errors > 10) fail($sformatf("model: port 3 line differs in %0d cycles", port3_line_errors));
`endif
    note($sformatf("model: %0d orders and %0d records compared", model_orders_compared, model_reports_compared));
    kalman_accuracy_note();
`endif
  endfunction

  // register table
  typedef struct {
    string name;
    string unit;
    logic [3:0] region;
    int instances;
    logic [13:0] offset;
    logic [31:0] reset;
    logic [31:0] ro;
    logic [31:0] rw;
    logic [31:0] w1p;
    logic [31:0] w1c;
    logic [31:0] wo;
    int contract;
    bit build;
    // instances of the second order port, walked by the failover register tests only
    logic [3:0] added;
  } reg_entry_t;

  `include "lpt_tb_regs.svh"

  reg_entry_t reg_table[$];
  int reg_index[string];

  initial begin
    load_reg_table(reg_table);
    foreach (reg_table[i]) reg_index[{reg_table[i].unit, ".", reg_table[i].name}] = i;
  end

  function automatic logic [19:0] reg_addr(input string unit, input string name, input int inst_no = 0);
    int i;
    string key = {unit, ".", name};
    if (!reg_index.exists(key)) begin
      fail($sformatf("no register %s", key));
      return 20'hFFFFF;
    end
    i = reg_index[key];
    return {reg_table[i].region, 2'(inst_no), reg_table[i].offset};
  endfunction

  task automatic reg_write(input string unit, input string name, input logic [31:0] value,
                           input int inst_no = 0);
    logic [1:0] resp;
    u_axil.write(reg_addr(unit, name, inst_no), value, resp);
    if (resp !== 2'b00) fail($sformatf("write %s.%s[%0d] = %h answered %b", unit, name, inst_no, value, resp));
  endtask

  task automatic reg_read(input string unit, input string name, output logic [31:0] value,
                          input int inst_no = 0);
    logic [1:0] resp;
    u_axil.read(reg_addr(unit, name, inst_no), value, resp);
    if (resp !== 2'b00) fail($sformatf("read %s.%s[%0d] answered %b", unit, name, inst_no, resp));
  endtask

  task automatic reg_expect(input string unit, input string name, input logic [31:0] expected,
                            input int inst_no = 0, input logic [31:0] mask = '1);
    logic [31:0] value;
    reg_read(unit, name, value, inst_no);
    if ((value & mask) !== (expected & mask))
      fail($sformatf("%s.%s[%0d] reads %h, expected %h (mask %h)", unit, name, inst_no, value, expected, mask));
  endtask

  // reset and start-up
  task automatic assert_reset(input int cycles);
    @(posedge clk);
    #(ClockPeriodNs * 0.37);
    rst_ni = 0;
    for (int p = 0; p < NumLinks; p++) tx_decoder[p].disable_check();
    ready_cycle = -1;
    repeat (cycles) @(posedge clk);
    #(ClockPeriodNs * 0.61);
    rst_ni = 1;
    reset_rise_cycle = cycle;
    // the logic leaves reset on the second edge, so cycle + 2 is its first cycle
    model_reset(cycle + 2);
  endtask

  task automatic wait_ready(input int limit = 20000);
    logic [31:0] value;
    logic [1:0] resp;
    int polls = 0;
    do begin
      u_axil.read(20'h00010, value, resp);
      polls++;
    end while (!(resp === 2'b00 && value[0] === 1'b1) && polls < limit);
    if (polls == limit) fail("engine never became ready");
    ready_cycle = cycle;
    model_ready(cycle);
    for (int p = 0; p < NumLinks; p++) tx_decoder[p].enable();
  endtask

  task automatic start_engine();
    assert_reset(5);
    wait_ready();
  endtask

  function automatic void serdes_start(input int port, input bit random_offset = 1);
    serdes[port] = new(port, seed + 64'(port) * 77);
    if (!random_offset) serdes[port].drop_bits = 0;
    serdes_on[port] = 1;
  endfunction

  function automatic void serdes_stop(input int port);
    serdes_on[port] = 0;
  endfunction

  task automatic wait_lock(input int port, input int limit = 20000);
    logic [31:0] value;
    int polls = 0;
    do begin
      reg_read("pcs", "STATUS", value, port);
      polls++;
      repeat (20) @(posedge clk);
    end while (value[0] !== 1'b1 && polls < limit / 20);
    if (value[0] !== 1'b1) fail($sformatf("port %0d never locked", port));
  endtask

  task automatic wait_serdes_idle(input int port, input int limit = 200000);
    int guard = 0;
    while (!serdes[port].idle() && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    if (guard == limit) fail($sformatf("serdes %0d did not drain", port));
  endtask

  // pcap of each order port
  function automatic int pcap_open(input string path);
    int fd = $fopen(path, "wb");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return 0;
    end
    // nanosecond pcap, link type ethernet
    pcap_word(fd, 32'hA1B2_3C4D);
    pcap_half(fd, 16'd2);
    pcap_half(fd, 16'd4);
    pcap_word(fd, 0);
    pcap_word(fd, 0);
    pcap_word(fd, 65535);
    pcap_word(fd, 1);
    return fd;
  endfunction

  function automatic void pcap_half(input int fd, input logic [15:0] value);
    $fwrite(fd, "%c%c", value[7:0], value[15:8]);
  endfunction

  function automatic void pcap_word(input int fd, input logic [31:0] value);
    $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  function automatic void pcap_record(input int fd, input lpt_tb_tx_frame f);
    longint unsigned ns;
    if (fd == 0) return;
    ns = longint'(real'(f.start_cycle) * ClockPeriodNs);
    pcap_word(fd, 32'(ns / 1_000_000_000));
    pcap_word(fd, 32'(ns % 1_000_000_000));
    pcap_word(fd, f.data.size());
    pcap_word(fd, f.data.size());
    foreach (f.data[i]) $fwrite(fd, "%c", f.data[i]);
  endfunction

  // Port 3's capture is opened at its first frame, so that a test that leaves port 3 idle leaves no empty
  // capture for the tshark check. NAME.pcap gives NAME.port3.pcap.
  function automatic string pcap_port3_path(input string path);
    if (path.len() > 5 && path.substr(path.len() - 5, path.len() - 1) == ".pcap")
      return {path.substr(0, path.len() - 6), ".port3.pcap"};
    return {path, ".port3"};
  endfunction

  function automatic void pcap_port3_record(input lpt_tb_tx_frame f);
    string path;
    if (pcap_port3_fd == 0 && $value$plusargs("pcap=%s", path)) pcap_port3_fd = pcap_open(pcap_port3_path(path));
    pcap_record(pcap_port3_fd, f);
  endfunction

  // case files from dv/tests/gen_cases.py
  lpt_tb_frame case_frames[$];
  string case_expect_unit[$];
  int case_expect_instance[$];
  string case_expect_register[$];
  longint case_expect_value[$];

  task automatic load_case(input string path);
    int fd;
    string word;
    string line;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open case file %s", path));
      return;
    end
    while (!$feof(fd)) begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) break;
      if (word.substr(0, 0) == "#") begin
        code = $fgets(line, fd);
      end else if (word == "group") begin
        int port, entry, udp, channel;
        logic [47:0] mac;
        code = $fscanf(fd, "%d %d %h %d %d", port, entry, mac, udp, channel);
        reg_write("parser", $sformatf("GROUP%0d_MATCH", entry), 0, port);
        reg_write("parser", $sformatf("GROUP%0d_ADDR_LO", entry), mac[31:0], port);
        reg_write("parser", $sformatf("GROUP%0d_ADDR_HI", entry), {16'h0, mac[47:32]}, port);
        reg_write("parser", $sformatf("GROUP%0d_MATCH", entry), {1'b1, 11'h0, 4'(channel), 16'(udp)}, port);
      end else if (word == "template") begin
        int port, index, msg_type, kind, id_off, price_off, size_off, side_off;
        code = $fscanf(fd, "%d %d %d %d %d %d %d %d", port, index, msg_type, kind, id_off, price_off, size_off,
                       side_off);
        load_template(port, index, msg_type, kind, id_off, price_off, size_off, side_off);
      end else if (word == "frame") begin
        lpt_tb_frame f = new();
        int port, length, count;
        string tag;
        code = $fscanf(fd, "%d %d %s", port, length, tag);
        f.port = port;
        f.tag = tag;
        for (int i = 0; i < length; i++) begin
          logic [7:0] value;
          code = $fscanf(fd, "%h", value);
          f.data.push_back(value);
        end
        code = $fscanf(fd, "%s %d", word, count);
        for (int i = 0; i < count; i++) begin
          int offset;
          code = $fscanf(fd, "%d", offset);
          f.price_end.push_back(offset);
        end
        code = $fscanf(fd, "%s", word);
        if (word != "end") fail($sformatf("case file %s: frame not closed", path));
        case_frames.push_back(f);
      end else if (word == "expect") begin
        string unit, name;
        int inst_no;
        longint value;
        code = $fscanf(fd, "%s %d %s %d", unit, inst_no, name, value);
        case_expect_unit.push_back(unit);
        case_expect_instance.push_back(inst_no);
        case_expect_register.push_back(name);
        case_expect_value.push_back(value);
      end else begin
        fail($sformatf("case file %s: unknown directive %s", path, word));
        break;
      end
    end
    $fclose(fd);
    note($sformatf("%s: %0d frames, %0d expectations", path, case_frames.size(), case_expect_value.size()));
  endtask

  task automatic check_case_expectations();
    foreach (case_expect_value[i])
      reg_expect(case_expect_unit[i], case_expect_register[i], 32'(case_expect_value[i]), case_expect_instance[i]);
  endtask

  task automatic load_template(input int port, input int index, input int msg_type, input int kind,
                               input int id_off, input int price_off, input int size_off, input int side_off);
    logic [31:0] status;
    logic [1:0] resp;
    reg_write("decoder", "TMPL_KIND", kind, port);
    reg_write("decoder", "TMPL_ID", (id_off >= 0) ? {1'b1, 15'h0, 16'(id_off)} : 0, port);
    reg_write("decoder", "TMPL_PRICE", (price_off >= 0) ? {1'b1, 15'h0, 16'(price_off)} : 0, port);
    reg_write("decoder", "TMPL_SIZE", (size_off >= 0) ? {1'b1, 15'h0, 16'(size_off)} : 0, port);
    reg_write("decoder", "TMPL_SIDE", (side_off >= 0) ? {1'b1, 15'h0, 16'(side_off)} : 0, port);
    reg_write("decoder", "TMPL_ORDER_ID", 0, port);
    u_axil.write(reg_addr("decoder", "TMPL_CMD", port), 32'(index), resp);
    if (resp !== 2'b00) fail($sformatf("template %0d of port %0d refused with %b", index, port, resp));
    reg_read("decoder", "TMPL_STATUS", status, port);
    if (status[2:0] != 0) fail($sformatf("template %0d of port %0d load code %0d", index, port, status[2:0]));
    reg_write("decoder", $sformatf("TYPE_%0d", index), {23'h0, 1'b1, 8'(msg_type)}, port);
  endtask

  // event records on the stream
  typedef struct {
    int input_number;
    logic [7:0] code;
    logic [7:0] source;
    logic [31:0] ns;
    logic [47:0] sec;
    logic [47:0] data;
    longint cycle;
  } event_rec_t;

  event_rec_t events_seen[$];
  lpt_tb_axis_record side_records_seen[$];
  int reports_seen;
  int record_cursor;

  function automatic void collect_records();
    while (record_cursor < u_axis.records.size()) begin
      lpt_tb_axis_record r = u_axis.records[record_cursor++];
      model_record(r);
      case (r.beats[0][7:0])
        8'h01: begin
          event_rec_t e;
          if (r.beats.size() != 3) fail($sformatf("event record of %0d beats", r.beats.size()));
          e.input_number = int'(r.beats[0][12:8]);
          e.code = r.beats[0][23:16];
          e.source = r.beats[0][31:24];
          e.ns = r.beats[0][63:32];
          e.sec = r.beats[1][47:0];
          e.data = (r.beats.size() > 2) ? r.beats[2][47:0] : '0;
          e.cycle = r.first_cycle;
          events_seen.push_back(e);
        end
        8'h02: begin
          if (r.beats.size() != 14) fail($sformatf("order report of %0d beats", r.beats.size()));
          reports_seen++;
        end
        8'h03, 8'h04, 8'h05: begin
          if (r.beats.size() != 3) fail($sformatf("record of type %h with %0d beats", r.beats[0][7:0], r.beats.size()));
          side_records_seen.push_back(r);
        end
        default: fail($sformatf("record of type %h", r.beats[0][7:0]));
      endcase
    end
  endfunction

  function automatic int count_events(input logic [7:0] code, input int source = -1);
    int n = 0;
    collect_records();
    foreach (events_seen[i])
      if (events_seen[i].code == code && (source < 0 || events_seen[i].source == source)) n++;
    return n;
  endfunction

  // end of test
  function automatic void finish_test();
    int model_errors = 0;
    model_final();
`ifdef TB_MODEL
    if (model_on) begin
      model_errors = lpt_model_errors();
      if (model_errors != 0) fail($sformatf("reference model: %0d errors, last: %s", model_errors,
                                            lpt_model_last_error()));
    end
`endif
    // the clock edges up to $finish must not reach the model, which has run ahead to the end
    model_on = 0;
    for (int p = 0; p < NumLinks; p++)
      note($sformatf("port %0d: %0d blocks sent, %0d slips, %0d tx frames, %0d remote fault blocks", p,
                     blocks_sent[p], slips_seen[p], tx_decoder[p].frames_seen, tx_decoder[p].remote_fault_blocks));
    if (pcap_fd != 0) $fclose(pcap_fd);
    if (pcap_port3_fd != 0) $fclose(pcap_port3_fd);
    if (error_count == 0) begin
      $display("TEST %s PASSED at cycle %0d", test_name, cycle);
      $display("1 passed, 0 failed");
    end else begin
      $display("TEST %s FAILED with %0d errors at cycle %0d", test_name, error_count, cycle);
      $display("0 passed, 1 failed");
      $error("test %s failed", test_name);
    end
    $finish;
  endfunction

  `include "tb_tests.svh"
`ifdef TB_COVERAGE
  `include "tb_coverage.svh"
`endif

  initial begin
    string pcap_path;
    longint value;
    void'($value$plusargs("test=%s", test_name));
    if ($value$plusargs("seed=%d", value)) seed = value;
    if ($value$plusargs("cycles=%d", value)) budget = value;
    if ($value$plusargs("pcap=%s", pcap_path)) pcap_fd = pcap_open(pcap_path);
    u_axil.seed(seed * 3 + 1);
    u_axis.seed(seed * 5 + 2);
    // port 3's SerDes sends idle from time zero, so that port 3 locks in every test
    serdes_start(OrderPort1);
    note($sformatf("test %s seed %0d build %0d indices %0d constituents %0d contracts", test_name, seed,
                   Cfg.NumIndices, Cfg.NumConstituents, Cfg.NumContracts));
`ifdef TB_COVERAGE
    run_coverage_test(test_name);
`else
    run_test(test_name);
`endif
    finish_test();
  end

endmodule
