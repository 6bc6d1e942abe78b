module lpt_tx_frame
  import lpt_pkg::*;
#(
    localparam int unsigned NumFields = 10,
    localparam int unsigned HostFields = 5,
    localparam int unsigned TemplateWords = 16,
    localparam int unsigned HostWords = 32,
    localparam int unsigned PadW = 8
) (
    input logic clk,
    input logic rst_ni,

    // configuration
    input logic [TemplateWords-1:0][63:0] template_i,
    input logic [              7:0]       template_len_i,
    input logic [             10:0]       max_frame_len_i,
    input logic [    NumFields-1:0][ 6:0] field_offset_i,
    input logic [    NumFields-1:0]       field_enable_i,
    input logic [    HostWords-1:0][63:0] host_words_i,
    input logic [              8:0]       host_len_i,
    input logic [   HostFields-1:0][ 7:0] host_offset_i,
    input logic [   HostFields-1:0]       host_enable_i,

    // field values, of the queue head in the start cycle and of the order in flight after it
    input logic [OrderIdW-1:0] order_id_i,
    input logic [ InstIdW-1:0] instrument_i,
    input logic [         7:0] side_i,
    input logic [  PriceW-1:0] price_i,
    input logic [   SizeW-1:0] qty_i,
    input logic [        15:0] ip_id_i,
    input logic [        31:0] seq_i,
    input logic [        31:0] ack_i,
    input logic [        15:0] ip_csum_i,
    input logic [        15:0] tcp_csum_i,

    // control
    input  logic start_i,
    input  logic start_host_i,
    input  logic resolved_i,
    input  logic bad_i,
    output logic ready_o,
    output logic busy_o,

    // beat to the encoder
    output logic        beat_valid_o,
    output logic        beat_fcs_o,
    output logic        beat_term_o,
    output logic [ 2:0] fcs_lane_o,
    output logic [63:0] beat_data_o,

    // outcome, held from one fcs decision to the next
    output logic [PadW-1:0] pad_beats_o,
    output logic            inverted_o,
    output logic            missing_o
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned FieldIndexW = 6;
  localparam int unsigned FieldBytes = 2 ** FieldIndexW;
  localparam int unsigned BeatW = 6;
  localparam int unsigned PositionW = 9;
  localparam int unsigned OffsetW = 8;
  localparam int unsigned FirstHostField = NumFields - HostFields;
  localparam int unsigned GapW = 2;

  // cycles from the terminate beat to the next start, gap blocks plus one
  localparam logic [GapW-1:0] GapOneIdle = 2'd2;
  localparam logic [GapW-1:0] GapTwoIdle = 2'd3;

  // first byte of each field in the field byte vector, and its length
  localparam int unsigned FieldBase[NumFields] = '{0, 8, 12, 13, 17, 21, 23, 27, 31, 33};
  localparam int unsigned FieldLen[NumFields] = '{8, 4, 1, 4, 4, 2, 4, 4, 2, 2};

  logic active_q;
  logic last_q;
  logic [BeatW-1:0] beat_q;
  logic [PadW-1:0] pad_q;
  logic [GapW-1:0] gap_q;
  logic [8:0] len_q;
  logic [PadW-1:0] pad_max_q;
  logic host_q;

  logic [BeatW-1:0] tail_beat;
  logic [2:0] fcs_lane;
  logic body;
  logic tail;
  logic fcs_now;
  logic short_tail;
  logic [11:0] spare_bytes;
  logic [8:0] spare_beats;
  logic [PadW-1:0] pad_max;

  logic [BeatW-1:0] next_beat;
  logic next_host;
  logic [NumFields-1:0][OffsetW-1:0] next_offset;
  logic [NumFields-1:0] next_enable;
  logic [63:0] word_q;
  logic [Lanes-1:0] next_hit;
  logic [Lanes-1:0][FieldIndexW-1:0] next_index;
  logic [Lanes-1:0] hit_q;
  logic [Lanes-1:0][FieldIndexW-1:0] index_q;
  logic [Lanes-1:0][PositionW-1:0] position;
  logic [Lanes-1:0][NumFields-1:0][PositionW-1:0] relative;

  logic [FieldBytes-1:0][7:0] field_bytes;
  logic [Lanes-1:0][7:0] lane_byte;
  logic [63:0] data;

  // frame position
  assign tail_beat = len_q[8:3];
  assign fcs_lane = len_q[2:0];
  assign body = active_q && !last_q && (beat_q < tail_beat);
  assign tail = active_q && !last_q && (beat_q == tail_beat);
  assign fcs_now = tail && (resolved_i || (pad_q == pad_max_q));
  assign short_tail = (fcs_lane <= 3'd3);

  assign ready_o = !active_q && (gap_q == '0);
  assign busy_o = active_q || (gap_q != '0);
  assign fcs_lane_o = fcs_lane;

  // longest pad that keeps the frame within the maximum length
  assign spare_bytes = {1'b0, max_frame_len_i} - {4'd0, template_len_i} - 12'd4;
  assign spare_beats = 9'(spare_bytes >> 3);
  assign pad_max = spare_beats[8] ? '0 : spare_beats[7:0];

  // beat built in the next cycle
  always_comb begin
    if (start_i) begin
      next_beat = BeatW'(1);
    end else if (body) begin
      next_beat = beat_q + BeatW'(1);
    end else if (active_q) begin
      next_beat = beat_q;
    end else begin
      next_beat = '0;
    end
  end

  // an idle port prefetches beat 0 of an order, and a host frame takes its beat 0 unpatched
  assign next_host = start_i ? start_host_i : (active_q && host_q);

  // host frames patch the session fields only
  always_comb begin
    for (int field = 0; field < NumFields; field++) begin
      next_offset[field] = {1'b0, field_offset_i[field]};
      next_enable[field] = field_enable_i[field];
      if (next_host) begin
        next_enable[field] = 1'b0;
      end
    end
    if (next_host) begin
      for (int field = 0; field < HostFields; field++) begin
        next_offset[FirstHostField+field] = host_offset_i[field];
        next_enable[FirstHostField+field] = host_enable_i[field];
      end
    end
  end

  // field map of the next beat
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      position[lane]   = {next_beat, 3'(lane)};
      next_hit[lane]   = 1'b0;
      next_index[lane] = '0;
      for (int field = NumFields - 1; field >= 0; field--) begin
        relative[lane][field] = position[lane] - {1'b0, next_offset[field]};
        if (next_enable[field] && (position[lane] >= {1'b0, next_offset[field]}) &&
            (relative[lane][field] < PositionW'(FieldLen[field]))) begin
          next_hit[lane] = 1'b1;
          next_index[lane] = FieldIndexW'(FieldBase[field]) + relative[lane][field][FieldIndexW-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    word_q  <= next_host ? host_words_i[next_beat[4:0]] : template_i[next_beat[3:0]];
    hit_q   <= next_hit;
    index_q <= next_index;
  end

  // field bytes in wire order, the table padded to a power of two
  always_comb begin
    field_bytes = '0;
    for (int index = 0; index < 8; index++) begin
      field_bytes[index] = order_id_i[8*index+:8];
    end
    for (int index = 0; index < 4; index++) begin
      field_bytes[8+index]  = instrument_i[8*index+:8];
      field_bytes[13+index] = price_i[8*index+:8];
      field_bytes[17+index] = qty_i[8*index+:8];
      field_bytes[23+index] = seq_i[8*(3-index)+:8];
      field_bytes[27+index] = ack_i[8*(3-index)+:8];
    end
    field_bytes[12] = side_i;
    for (int index = 0; index < 2; index++) begin
      field_bytes[21+index] = ip_id_i[8*(1-index)+:8];
      field_bytes[31+index] = ip_csum_i[8*(1-index)+:8];
      field_bytes[33+index] = tcp_csum_i[8*(1-index)+:8];
    end
  end

  // patch and mask
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (start_i && start_host_i) begin
        lane_byte[lane] = host_words_i[0][8*lane+:8];
      end else if (hit_q[lane]) begin
        lane_byte[lane] = field_bytes[index_q[lane]];
      end else begin
        lane_byte[lane] = word_q[8*lane+:8];
      end
      if (start_i || body || (tail && (pad_q == '0) && (3'(lane) < fcs_lane))) begin
        data[8*lane+:8] = lane_byte[lane];
      end else begin
        data[8*lane+:8] = 8'd0;
      end
    end
  end

  always_ff @(posedge clk) begin
    beat_data_o <= data;
  end

  // beat sequence
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      last_q <= 1'b0;
      beat_q <= '0;
      pad_q <= '0;
      gap_q <= '0;
      len_q <= 9'd60;
      pad_max_q <= '0;
      host_q <= 1'b0;
      beat_valid_o <= 1'b0;
      beat_fcs_o <= 1'b0;
      beat_term_o <= 1'b0;
      pad_beats_o <= '0;
      inverted_o <= 1'b0;
      missing_o <= 1'b0;
    end else begin
      beat_valid_o <= start_i || active_q;
      beat_fcs_o   <= fcs_now;
      beat_term_o  <= last_q || (fcs_now && short_tail);

      if (start_i) begin
        active_q <= 1'b1;
        last_q <= 1'b0;
        beat_q <= BeatW'(1);
        pad_q <= '0;
        host_q <= start_host_i;
        if (start_host_i) begin
          len_q <= host_len_i;
          pad_max_q <= '0;
        end else begin
          len_q <= {1'b0, template_len_i};
          pad_max_q <= pad_max;
        end
      end else if (active_q) begin
        if (last_q) begin
          active_q <= 1'b0;
          last_q <= 1'b0;
          gap_q <= GapOneIdle;
        end else if (body) begin
          beat_q <= beat_q + BeatW'(1);
        end else if (fcs_now) begin
          pad_beats_o <= pad_q;
          inverted_o  <= bad_i || !resolved_i;
          missing_o   <= !resolved_i;
          if (short_tail) begin
            active_q <= 1'b0;
            gap_q <= GapTwoIdle;
          end else begin
            last_q <= 1'b1;
          end
        end else begin
          pad_q <= pad_q + PadW'(1);
        end
      end else if (gap_q != '0) begin
        gap_q <= gap_q - GapW'(1);
      end
    end
  end

  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> ready_o)
  else $error("frame started while the port is busy");
  a_pad_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) active_q |-> pad_q <= pad_max_q)
  else $error("pad beyond the maximum frame length");
  a_beat_bound :
  assert property (@(posedge clk) disable iff (!rst_ni) active_q |-> beat_q <= tail_beat)
  else $error("beat index past the template");
  a_len_range :
  assert property (@(posedge clk) disable iff (!rst_ni)
    len_q >= 9'd60 && len_q <= (host_q ? 9'd256 : 9'd128))
  else $error("latched frame length out of range");
  a_host_no_pad :
  assert property (@(posedge clk) disable iff (!rst_ni) active_q && host_q |-> pad_q == '0)
  else $error("pad beat in a host frame");
  a_gap_after_term :
  assert property (@(posedge clk) disable iff (!rst_ni) beat_valid_o && beat_term_o |-> !active_q)
  else $error("frame active after its terminate beat");

endmodule
