module lpt_order_tx_props
  import lpt_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_ni,
    input  logic                                    track_i,
    input  order_t                                  order_i,
    input  vbus_t      [NumPorts-1:0]               vbus_i,
    input  vsb_t       [NumPorts-1:0]               vsb_i,
    input  release_t                                release_o,
    input  order_rpt_t                              report_o,
    input  logic       [        65:0]               tx_block_o,
    input  logic                                    fail_i,
    input  logic                                    down_i,
    input  logic                                    go_i,
    input  logic       [OrderIdW-1:0]               head_id_i,
    input  logic                                    fcs_encoded_i,
    output logic                                    capture_o,
    output logic                                    tracking_o,
    output logic       [OrderIdW-1:0]               tracked_id_o,
    output logic       [  EntryW-1:0]               tracked_entry_o,
    output logic                                    tracked_report_o,
    output logic       [NumPorts-1:0]               verdict_pending_o,
    output logic       [NumPorts-1:0]               verdict_bad_o,
    output logic       [NumPorts-1:0][FrameIdW-1:0] verdict_frame_o,
    output logic                                    trigger_bad_o,
    output logic                                    trigger_pending_o,
    output logic                                    line_fresh_o,
    output logic                                    line_open_next_o,
    output logic       [        31:0]               line_crc_o,
    output logic       [        31:0]               line_crc_next_o,
    output logic                                    line_fcs_ok_o,
    output logic                                    fail_hit_o
);

  // one order at a time is followed, picked by track_i when it enters
  logic tracking_q;
  logic [OrderIdW-1:0] id_q;
  logic [EntryW-1:0] entry_q;
  logic [NumPorts-1:0] pending_q;
  logic [NumPorts-1:0] bad_q;
  logic [NumPorts-1:0][FrameIdW-1:0] frame_q;
  logic capture;
  logic tracked_report;
  logic tracked_purge;

  assign capture = order_i.req.valid && track_i && !tracking_q;
  // a failure purge reports an order that never reached the line
  assign tracked_report = tracking_q && report_o.order.req.valid &&
      (report_o.order.order_id == id_q) && (report_o.resolve != ResolvePurged);
  assign tracked_purge = tracking_q && release_o.valid && (release_o.entry == entry_q);

  // verdict of each trigger: scoreboard at entry, then every broadcast
  logic [NumPorts-1:0] pending_next;
  logic [NumPorts-1:0] bad_next;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      logic [FrameIdW-1:0] frame;
      logic pending;
      logic bad;
      if (capture) begin
        frame = order_i.req.trig[port].frame_id;
        pending = order_i.req.trig[port].valid && vsb_i[port].pending[frame];
        bad = order_i.req.trig[port].valid && !vsb_i[port].pending[frame] && vsb_i[port].bad[frame];
      end else begin
        frame = frame_q[port];
        pending = pending_q[port];
        bad = bad_q[port];
      end
      if (pending && vbus_i[port].done && (vbus_i[port].done_id == frame)) begin
        pending = 1'b0;
        bad = !vbus_i[port].good;
      end else if (pending && vbus_i[port].start && (vbus_i[port].start_id == frame)) begin
        pending = 1'b0;
        bad = 1'b1;
      end
      pending_next[port] = pending;
      bad_next[port] = bad;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      id_q <= '0;
      entry_q <= '0;
      pending_q <= '0;
      bad_q <= '0;
      frame_q <= '0;
    end else begin
      pending_q <= pending_next;
      bad_q <= bad_next;
      if (capture) begin
        tracking_q <= 1'b1;
        id_q <= order_i.order_id;
        entry_q <= order_i.entry;
        for (int port = 0; port < NumPorts; port++) begin
          frame_q[port] <= order_i.req.trig[port].frame_id;
        end
      end else if (tracked_report || tracked_purge) begin
        tracking_q <= 1'b0;
      end
    end
  end

  // the session failed between the start of the followed order and its first fcs byte
  logic started_q;
  logic fcs_encoded_q;
  logic fail_hit_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      fcs_encoded_q <= 1'b0;
      fail_hit_q <= 1'b0;
    end else if (capture) begin
      started_q <= 1'b0;
      fcs_encoded_q <= 1'b0;
      fail_hit_q <= 1'b0;
    end else if (tracking_q) begin
      if (!started_q && go_i && (head_id_i == id_q)) begin
        started_q  <= 1'b1;
        fail_hit_q <= fail_i;
      end else if (started_q && !fcs_encoded_q) begin
        if (fcs_encoded_i) begin
          fcs_encoded_q <= 1'b1;
        end
        if (fail_i) begin
          fail_hit_q <= 1'b1;
        end
      end
    end
  end

  assign fail_hit_o = fail_hit_q;

  assign capture_o = capture;
  assign tracking_o = tracking_q;
  assign tracked_id_o = id_q;
  assign tracked_entry_o = entry_q;
  assign verdict_pending_o = pending_q;
  assign verdict_bad_o = bad_q;
  assign verdict_frame_o = frame_q;
  assign tracked_report_o = tracked_report;
  assign trigger_bad_o = |bad_q;
  assign trigger_pending_o = |pending_q;

  // line side: every frame on tx_block_o is descrambled and its fcs checked
  localparam logic [31:0] CrcPoly = 32'hedb8_8320;
  localparam logic [31:0] CrcStart = 32'hffff_ffff;

  function automatic logic [31:0] crc_bytes(logic [31:0] crc, logic [63:0] data, int count);
    logic [31:0] value;
    value = crc;
    for (int index = 0; index < 8; index++) begin
      if (index < count) begin
        for (int bit_index = 0; bit_index < 8; bit_index++) begin
          value = (value >> 1) ^ ((value[0] ^ data[8*index+bit_index]) ? CrcPoly : 32'd0);
        end
      end
    end
    return value;
  endfunction

  logic line_fresh_q;
  logic [57:0] line_state_q;
  logic line_open_q;
  logic [31:0] line_crc_q;
  logic [121:0] line_stream;
  logic [63:0] line_data;
  logic line_start;
  logic line_block;
  logic line_term;
  int line_count;
  logic line_open_next;
  logic [31:0] line_crc_next;
  logic line_fcs_good;
  logic [31:0] line_crc_prev_q;
  logic [63:0] line_data_prev_q;
  logic [31:0] line_fcs_sent;
  logic [31:0] line_fcs_expected;

  always_comb begin
    line_stream = {tx_block_o[65:2], line_state_q};
    for (int bit_index = 0; bit_index < 64; bit_index++) begin
      line_data[bit_index] = line_stream[58+bit_index] ^ line_stream[19+bit_index] ^
          line_stream[bit_index];
    end
  end

  // the block after reset is sent unscrambled
  always_comb begin
    line_start = 1'b0;
    line_block = 1'b0;
    line_term  = 1'b0;
    line_count = 0;
    if (!line_fresh_q && (tx_block_o[1:0] == 2'b10)) begin
      line_block = 1'b1;
    end else if (!line_fresh_q && (tx_block_o[1:0] == 2'b01)) begin
      unique case (line_data[7:0])
        8'h78:   line_start = 1'b1;
        8'h87:   {line_term, line_count} = {1'b1, 32'd0};
        8'h99:   {line_term, line_count} = {1'b1, 32'd1};
        8'haa:   {line_term, line_count} = {1'b1, 32'd2};
        8'hb4:   {line_term, line_count} = {1'b1, 32'd3};
        8'hcc:   {line_term, line_count} = {1'b1, 32'd4};
        8'hd2:   {line_term, line_count} = {1'b1, 32'd5};
        8'he1:   {line_term, line_count} = {1'b1, 32'd6};
        8'hff:   {line_term, line_count} = {1'b1, 32'd7};
        default: ;
      endcase
    end
  end

  always_comb begin
    line_open_next = line_start || (line_open_q && line_block);
    line_crc_next  = line_crc_q;
    if (line_start) begin
      line_crc_next = CrcStart;
    end else if (line_open_q && line_block) begin
      line_crc_next = crc_bytes(line_crc_q, line_data, 8);
    end else if (line_open_q && line_term) begin
      line_crc_next = crc_bytes(line_crc_q, {8'd0, line_data[63:8]}, line_count);
    end
  end

  // the fcs is the last four bytes, partly in the block before when the terminate holds fewer
  always_comb begin
    if (line_count >= 4) begin
      line_fcs_sent = 32'({8'd0, line_data[63:8]} >> (8 * (line_count - 4)));
      line_fcs_expected = ~crc_bytes(line_crc_q, {8'd0, line_data[63:8]}, line_count - 4);
    end else begin
      line_fcs_sent = 32'({{8'd0, line_data[63:8]}, line_data_prev_q} >> (8 * (line_count + 4)));
      line_fcs_expected = ~crc_bytes(line_crc_prev_q, line_data_prev_q, line_count + 4);
    end
    line_fcs_good = line_open_q && line_term && (line_fcs_sent == line_fcs_expected);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      line_fresh_q <= 1'b1;
      line_state_q <= '1;
      line_open_q <= 1'b0;
      line_crc_q <= CrcStart;
      line_crc_prev_q <= CrcStart;
      line_data_prev_q <= '0;
    end else begin
      line_fresh_q <= 1'b0;
      if (!line_fresh_q) begin
        line_state_q <= tx_block_o[65:8];
      end
      line_open_q <= line_open_next;
      line_crc_q <= line_crc_next;
      line_crc_prev_q <= line_crc_q;
      line_data_prev_q <= line_data;
    end
  end

  assign line_fresh_o = line_fresh_q;
  assign line_open_next_o = line_open_next;
  assign line_crc_o = line_crc_q;
  assign line_crc_next_o = line_crc_next;
  assign line_fcs_ok_o = !tracked_report || (line_open_q && line_term &&
      (line_fcs_good == !report_o.fcs_inverted));

  p_bad_trigger_poisons :
  assert property (@(posedge clk) disable iff (!rst_ni)
    tracked_report && trigger_bad_o |-> report_o.fcs_inverted)
  else $error("order with a bad trigger frame left with a good fcs");

  p_pending_trigger_poisons :
  assert property (@(posedge clk) disable iff (!rst_ni)
    tracked_report && trigger_pending_o |-> report_o.fcs_inverted)
  else $error("order with an unresolved trigger frame left with a good fcs");

  p_fail_poisons :
  assert property (@(posedge clk) disable iff (!rst_ni)
    tracked_report && fail_hit_q |-> report_o.fcs_inverted)
  else $error("order in flight at its session's down cycle left with a good fcs");

  p_no_start_down :
  assert property (@(posedge clk) disable iff (!rst_ni) down_i |-> !go_i)
  else $error("order started on a down port");

  p_line_fcs :
  assert property (@(posedge clk) disable iff (!rst_ni) line_fcs_ok_o)
  else $error("fcs on the line differs from the report of the order");

endmodule
