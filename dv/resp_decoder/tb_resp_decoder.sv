module tb_resp_decoder;
  import lpt_pkg::*;

  localparam logic [13:0] RegKind = 14'h000;
  localparam logic [13:0] RegOrderId = 14'h014;
  localparam logic [13:0] RegPrice = 14'h008;
  localparam logic [13:0] RegSize = 14'h00C;
  localparam logic [13:0] RegCmd = 14'h018;
  localparam logic [13:0] RegStatus = 14'h01C;
  localparam logic [13:0] RegExtent = 14'h020;
  localparam logic [13:0] RegValid = 14'h024;
  localparam logic [13:0] RegLeaves = 14'h028;
  localparam logic [13:0] RegType0 = 14'h040;
  localparam logic [13:0] RegMalformed = 14'h210;
  localparam logic [13:0] RegResponses = 14'h220;
  localparam logic [13:0] RegRespReset = 14'h240;
  localparam logic [13:0] RegRespState = 14'h244;
  localparam int HeaderBeats = 5;
  localparam int FieldEnable = 31;

  // the two response templates of the test, and one type left unmatched
  localparam logic [7:0] TypeFill = 8'h46;
  localparam logic [7:0] TypeDone = 8'h44;
  localparam logic [7:0] TypeIgnore = 8'h49;
  localparam logic [7:0] TypeMiss = 8'h58;
  localparam int FillLength = 24;
  localparam int DoneLength = 12;

  logic clk;
  logic rst_n;
  pbeat_t pbeat;
  seg_hdr_t segment;
  vflag_t drop;
  vbus_t vbus;
  vsb_t vsb;
  resp_t resp;
  vflag_t bad;
  event_t event_rec;
  vflag_t lost;
  logic [3:0] lost_cause;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;

  lpt_resp_decoder u_dut (
      .clk         (clk),
      .rst_ni      (rst_n),
      .pbeat_i     (pbeat),
      .segment_i   (segment),
      .drop_i      (drop),
      .vbus_i      (vbus),
      .vsb_i       (vsb),
      .resp_o      (resp),
      .bad_o       (bad),
      .event_o     (event_rec),
      .lost_o      (lost),
      .lost_cause_o(lost_cause),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (reg_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // cycle count, read and written at the falling edge
  int cycle;
  always @(posedge clk) cycle <= cycle + 1;

  int errors;
  int checks;

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // expected responses with their cycle, and the expected flags
  typedef struct {
    int cycle;
    msg_kind_e kind;
    logic [FrameIdW-1:0] frame_id;
    logic [63:0] order_id;
    logic [31:0] price;
    logic [31:0] size;
    logic [31:0] leaves;
  } expect_t;

  expect_t expected[$];
  int expect_lost_cycle;
  logic [FrameIdW-1:0] expect_lost_frame;
  logic [3:0] expect_lost_cause;
  int responses_seen;
  int findings_seen;

  // response checker
  always @(negedge clk) begin
    if (rst_n) begin
      if (resp.valid) begin
        responses_seen++;
        if (expected.size() == 0) begin
          check(1'b0, "response that no message explains");
        end else begin
          check(expected[0].cycle == cycle, $sformatf(
                "response in cycle %0d, expected %0d", cycle, expected[0].cycle));
          check(resp.kind == expected[0].kind, "response kind");
          check(resp.frame_id == expected[0].frame_id, "response frame ID");
          check(resp.order_id == expected[0].order_id, "response order ID");
          check(resp.price == expected[0].price, "response price");
          check(resp.size == expected[0].size, "response size");
          check(resp.leaves == expected[0].leaves, "response leaves");
          void'(expected.pop_front());
        end
      end else if (expected.size() != 0) begin
        check(expected[0].cycle > cycle, $sformatf(
              "response of cycle %0d missing", expected[0].cycle));
        if (expected[0].cycle <= cycle) void'(expected.pop_front());
      end

      check(lost.valid == (cycle == expect_lost_cycle), "lost_o in its cycle only");
      if (lost.valid) begin
        check(lost.frame_id == expect_lost_frame, "lost_o frame ID");
        check(lost_cause == expect_lost_cause, "lost_o cause");
      end
      check(bad.valid == (cycle == expect_lost_cycle + 1), "bad_o the cycle after the finding");
      check(event_rec.valid == bad.valid, "event with bad_o");
      if (bad.valid) begin
        findings_seen++;
        check(bad.frame_id == expect_lost_frame, "bad_o frame ID");
        check(event_rec.code == EvMalformed && event_rec.source == 8'(EvSrcRespDecoder),
              "malformed event code and source");
        check(event_rec.data == {20'd0, expect_lost_cause, 16'd0, expect_lost_frame, 4'd0},
              "malformed event data");
      end
    end
  end

  // register bus, acknowledged in the request cycle
  task automatic reg_access(input bit write, input logic [13:0] addr, input logic [31:0] wdata,
                            output bit err, output logic [31:0] rdata);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr  = addr;
    reg_req.wdata = wdata;
    reg_req.wstrb = 4'hF;
    #1;
    check(reg_rsp.ack, $sformatf("access to 0x%03x acknowledged at once", addr));
    err   = reg_rsp.err;
    rdata = reg_rsp.rdata;
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic reg_write(input logic [13:0] addr, input logic [31:0] wdata);
    bit err;
    logic [31:0] rdata;
    reg_access(1'b1, addr, wdata, err, rdata);
    check(!err, $sformatf("write of 0x%03x without err", addr));
  endtask

  task automatic reg_read(input logic [13:0] addr, output logic [31:0] rdata);
    bit err;
    reg_access(1'b0, addr, '0, err, rdata);
    check(!err, $sformatf("read of 0x%03x without err", addr));
  endtask

  task automatic expect_read(input logic [13:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    reg_read(addr, rdata);
    check(rdata == value, $sformatf("%s: read 0x%08x, expected 0x%08x", what, rdata, value));
  endtask

  task automatic wait_idle_command();
    logic [31:0] status;
    do reg_read(RegStatus, status); while (status[8]);
  endtask

  // template i of kind, with order ID at 3 and optional price, size, leaves
  task automatic load_template(input int index, input msg_kind_e kind, input bit with_fields,
                               output bit err);
    logic [31:0] rdata;
    reg_write(RegKind, 32'(kind));
    reg_write(RegOrderId, (32'd1 << FieldEnable) | 32'd3);
    reg_write(RegPrice, with_fields ? ((32'd1 << FieldEnable) | 32'd11) : 32'd0);
    reg_write(RegSize, with_fields ? ((32'd1 << FieldEnable) | 32'd15) : 32'd0);
    reg_write(RegLeaves, with_fields ? ((32'd1 << FieldEnable) | 32'd19) : 32'd0);
    reg_access(1'b1, RegCmd, 32'(index), err, rdata);
    wait_idle_command();
  endtask

  // one message as bytes, little-endian fields at the template offsets
  typedef byte unsigned bytes_t[$];

  function automatic bytes_t message(logic [7:0] msg_type, int length, logic [63:0] order_id,
                                     logic [31:0] price, logic [31:0] size, logic [31:0] leaves);
    bytes_t data;
    for (int index = 0; index < length; index++) data.push_back(8'(index * 7 + 1));
    data[0] = length[7:0];
    data[1] = length[15:8];
    data[2] = msg_type;
    for (int index = 0; index < 8 && 3 + index < length; index++) begin
      data[3+index] = order_id[8*index+:8];
    end
    for (int index = 0; index < 4; index++) begin
      if (length >= 15) data[11+index] = price[8*index+:8];
      if (length >= 19) data[15+index] = size[8*index+:8];
      if (length >= 23) data[19+index] = leaves[8*index+:8];
    end
    return data;
  endfunction

  // reference stream: message bytes waiting for their end, across segments
  bytes_t stream;
  bytes_t stream_committed;

  function automatic logic [31:0] word_at(bytes_t data, int start);
    return {data[start+3], data[start+2], data[start+1], data[start]};
  endfunction

  // the cycle in which byte j of the payload is at the input
  function automatic int byte_cycle(int first_cycle, int pay_start, int j);
    return first_cycle + (pay_start + j) / 8;
  endfunction

  // one segment: header beats, payload from lane pay_start, one fcs beat, with responses
  // predicted from the bytes; verdict_bad makes the capture see a bad verdict
  logic [FrameIdW-1:0] frame_id;
  int malformed_at;

  task automatic send_segment(bytes_t payload, int pay_start, bit verdict_bad, bit hold_verdict);
    int beats;
    int first_cycle;
    int end_cycle;
    int position;
    bytes_t live;
    beats = (pay_start + payload.size() + 7) / 8;
    frame_id = frame_id + 1'b1;

    // prediction before the beats go out, from the cycle the first payload beat will have
    first_cycle = cycle + 1 + HeaderBeats;
    live = stream;
    for (int index = 0; index < payload.size(); index++) begin
      live.push_back(payload[index]);
      if (live.size() >= 2) begin
        int length;
        length = {live[1], live[0]};
        if (length < 8 && malformed_at < 0) begin
          malformed_at = byte_cycle(first_cycle, pay_start, index) + 1;
          expect_lost_cycle = malformed_at;
          expect_lost_frame = frame_id;
          expect_lost_cause = 4'd5;
        end
        if (malformed_at < 0 && live.size() == length) begin
          expect_t item;
          item.cycle = byte_cycle(first_cycle, pay_start, index) + 3;
          item.frame_id = frame_id;
          item.order_id = {word_at(live, 7), word_at(live, 3)};
          item.price = '0;
          item.size = '0;
          item.leaves = '0;

          // a response leaves before its segment's verdict, good or bad
          if (live[2] == TypeFill) begin
            item.kind   = KindFill;
            item.price  = word_at(live, 11);
            item.size   = word_at(live, 15);
            item.leaves = word_at(live, 19);
            expected.push_back(item);
          end else if (live[2] == TypeDone) begin
            item.kind = KindDone;
            expected.push_back(item);
          end
          live.delete();
        end
      end
    end

    vsb.pending[frame_id] = hold_verdict;
    vsb.bad[frame_id] = verdict_bad;
    for (int beat = 0; beat < HeaderBeats + beats + 1; beat++) begin
      @(negedge clk);
      pbeat = '0;
      pbeat.valid = 1'b1;
      pbeat.sof = beat == 0;
      pbeat.eof = beat == HeaderBeats + beats;
      pbeat.frame_id = frame_id;
      pbeat.stamp = '{sec: 48'(frame_id), ns: 32'(cycle)};
      pbeat.kind = PayNone;
      segment = '0;
      if (beat >= HeaderBeats && beat < HeaderBeats + beats) begin
        pbeat.pay = 1'b1;
        pbeat.kind = PayTcp;
        pbeat.pay_first = beat == HeaderBeats;
        pbeat.pay_start = pbeat.pay_first ? 3'(pay_start) : 3'd0;
        pbeat.pay_last = beat == HeaderBeats + beats - 1;
        for (int lane = 0; lane < 8; lane++) begin
          position = (beat - HeaderBeats) * 8 + lane - pay_start;
          pbeat.data[8*lane+:8] = (position >= 0 && position < payload.size()) ?
              payload[position] : 8'hEE;
        end
        if (pbeat.pay_last) begin
          pbeat.pay_end = 3'((pay_start + payload.size() - 1) % 8);
          end_cycle = cycle;
        end
        if (pbeat.pay_first) begin
          check(cycle == first_cycle, "first payload beat in its predicted cycle");
          segment.valid = 1'b1;
          segment.frame_id = frame_id;
        end
      end
    end
    @(negedge clk);
    pbeat = '0;

    // the reference commits at a good verdict, and the stream returns on a bad one
    if (!verdict_bad && malformed_at < 0) begin
      stream = live;
    end
    if (hold_verdict) begin
      repeat (6) @(negedge clk);
      vbus.done = 1'b1;
      vbus.done_id = frame_id;
      vbus.good = !verdict_bad;
      @(negedge clk);
      vbus = '0;
      vsb.pending[frame_id] = 1'b0;
    end
    repeat (8) @(negedge clk);
    check(cycle > end_cycle + 4, "segment captured before the next one");
  endtask

  function automatic bytes_t concat(bytes_t first, bytes_t second);
    bytes_t result;
    result = first;
    foreach (second[index]) result.push_back(second[index]);
    return result;
  endfunction

  // random stream of responses, type misses and ignored messages, cut at random points
  task automatic random_traffic(int messages);
    bytes_t all;
    bytes_t piece;
    int cut;
    for (int index = 0; index < messages; index++) begin
      int pick;
      pick = $urandom_range(0, 9);
      if (pick < 5) begin
        all = concat(
            all,
            message(
                TypeFill,
                FillLength + $urandom_range(
                    0, 20
                ),
                {
                  $urandom, $urandom
                },
                $urandom,
                $urandom,
                $urandom)
        );
      end else if (pick < 7) begin
        all = concat(all, message(TypeDone, DoneLength + $urandom_range(0, 5), {$urandom, $urandom},
                                  0, 0, 0));
      end else if (pick < 8) begin
        all = concat(all, message(TypeIgnore, 8 + $urandom_range(0, 40), 0, 0, 0, 0));
      end else begin
        all = concat(all, message(TypeMiss, 8 + $urandom_range(0, 3), 0, 0, 0, 0));
      end
    end
    while (all.size() != 0) begin
      cut = $urandom_range(1, all.size() < 90 ? all.size() : 90);
      piece.delete();
      for (int index = 0; index < cut; index++) piece.push_back(all.pop_front());
      send_segment(piece, $urandom_range(0, 1) ? 6 : 2, 1'b0, $urandom_range(0, 3) == 0);
    end
  endtask

  initial begin
    bit err;
    logic [31:0] rdata;
    int seed;
    static
    logic [13:0]
    feed_only[11] = '{
        14'h080,
        14'h088,
        14'h0A0,
        14'h0C0,
        14'h0E0,
        14'h100,
        14'h200,
        14'h214,
        14'h21C,
        14'h260,
        14'h3FC
    };
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    expect_lost_cycle = -10;
    malformed_at = -1;
    frame_id = '0;
    pbeat = '0;
    segment = '0;
    drop = '0;
    vbus = '0;
    vsb = '0;
    reg_req = '0;
    cycle = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // registers of a feed decoder's response stream, and feed-only offsets
    expect_read(RegValid, 32'd0, "no template valid after reset");
    expect_read(RegRespState, 32'd0, "stream state after reset");
    foreach (feed_only[index]) begin
      logic [13:0] addr;
      addr = feed_only[index];
      reg_access(1'b0, addr, '0, err, rdata);
      check(err, $sformatf("feed-only offset 0x%03x answers err", addr));
      reg_access(1'b1, addr, 32'hFFFF_FFFF, err, rdata);
      check(err, $sformatf("write to feed-only offset 0x%03x answers err", addr));
    end
    reg_access(1'b0, RegKind | 14'h2, '0, err, rdata);
    check(err, "misaligned access answers err");
    reg_access(1'b1, RegCmd, 32'h300, err, rdata);
    check(err, "template operation 3 answers err");

    // a fill template without its order ID is rejected with code 2
    reg_write(RegKind, 32'(KindFill));
    reg_write(RegOrderId, 32'd3);
    reg_access(1'b1, RegCmd, 32'd1, err, rdata);
    check(err, "rejected load answers err");
    wait_idle_command();
    expect_read(RegStatus, 32'd2, "check code of the rejected load");
    expect_read(RegValid, 32'd0, "rejected template stays invalid");

    load_template(0, KindFill, 1'b1, err);
    check(!err, "fill template accepted");
    expect_read(RegExtent, 32'd23, "extent of the fill template");
    load_template(1, KindDone, 1'b0, err);
    check(!err, "done template accepted");
    reg_write(RegKind, 32'(KindIgnore));
    reg_write(RegOrderId, 32'd0);
    reg_write(RegPrice, 32'd0);
    reg_write(RegSize, 32'd0);
    reg_write(RegLeaves, 32'd0);
    reg_access(1'b1, RegCmd, 32'd2, err, rdata);
    check(!err, "ignore template accepted");
    wait_idle_command();
    expect_read(RegValid, 32'h7, "three templates valid");
    reg_write(RegType0, {23'd0, 1'b1, TypeFill});
    wait_idle_command();
    reg_write(RegType0 + 14'h4, {23'd0, 1'b1, TypeDone});
    wait_idle_command();
    reg_write(RegType0 + 14'h8, {23'd0, 1'b1, TypeIgnore});
    wait_idle_command();
    expect_read(RegType0 + 14'h4, {23'd0, 1'b1, TypeDone}, "type table entry 1");

    // a read back copies the template into staging
    reg_write(RegCmd, 32'h101);
    expect_read(RegKind, 32'(KindDone), "kind read back");
    expect_read(RegOrderId, (32'd1 << FieldEnable) | 32'd3, "order ID offset read back");

    // directed: two whole responses, then one split over two segments
    send_segment(concat(
                 message(
                     TypeFill, FillLength, 64'h1122_3344_5566_7788, 32'd1000, 32'd5, 32'd7
                 ),
                 message(
                     TypeDone, DoneLength, 64'h99, 0, 0, 0)
                 ), 2, 1'b0, 1'b0);
    send_segment(message(TypeFill, FillLength, 64'hA, 32'd2, 32'd3, 32'd4), 6, 1'b0, 1'b1);
    begin
      bytes_t split;
      bytes_t head;
      bytes_t tail;
      split = message(TypeFill, FillLength + 9, 64'hBEEF, -32'sd5, 32'd9, 32'd0);
      for (int index = 0; index < split.size(); index++) begin
        if (index < 13) head.push_back(split[index]);
        else tail.push_back(split[index]);
      end
      send_segment(head, 2, 1'b0, 1'b0);
      expect_read(RegRespState, 32'd1, "stream inside a message between segments");

      // the rest comes first with a bad verdict and is decoded again when it is resent
      send_segment(tail, 6, 1'b1, 1'b0);
      expect_read(RegRespState, 32'd1, "bad verdict returns the stream to the split message");
      send_segment(tail, 6, 1'b0, 1'b0);
    end
    expect_read(RegRespState, 32'd0, "stream at a message boundary");

    // a table write waits for a cycle without a response beat, and a second one is refused
    fork
      send_segment(message(TypeIgnore, 90, 0, 0, 0, 0), 2, 1'b0, 1'b0);
      begin
        logic [31:0] status;
        @(negedge clk);
        while (!(pbeat.valid && pbeat.pay)) @(negedge clk);
        reg_write(RegType0 + 14'hC, {23'd0, 1'b1, 8'h33});
        reg_read(RegStatus, status);
        check(status[8], "type write pending during the segment");
        reg_access(1'b1, RegType0 + 14'h10, {23'd0, 1'b1, 8'h34}, err, rdata);
        check(err, "second deferred write refused while one waits");
      end
    join
    wait_idle_command();
    expect_read(RegType0 + 14'hC, {23'd0, 1'b1, 8'h33}, "deferred type write applied");
    expect_read(RegType0 + 14'h10, 32'd0, "refused type write changed nothing");

    // random traffic with every verdict good
    random_traffic(200);

    // A message length below 8 stops the stream, and its flag makes the segment's verdict
    // bad, which returns the stream to the segment's first byte.
    send_segment(concat(
                 message(TypeFill, FillLength, 64'h77, 1, 2, 3), message(TypeFill, 5, 0, 0, 0, 0)),
                 2, 1'b1, 1'b0);
    check(findings_seen == 1, "one malformed finding");
    expect_read(RegMalformed, 32'd1, "CNT_MALFORMED after the finding");
    expect_read(RegRespState, 32'd0, "bad verdict restores the stream");
    malformed_at = -1;
    send_segment(message(TypeDone, DoneLength, 64'h55, 0, 0, 0), 2, 1'b0, 1'b0);

    // RESP_RESET drops a partial message
    begin
      bytes_t head;
      head = message(TypeFill, FillLength, 64'h66, 0, 0, 0);
      head = head[0:9];
      send_segment(head, 2, 1'b0, 1'b0);
    end
    expect_read(RegRespState, 32'd1, "stream inside a message");
    reg_write(RegRespReset, 32'd1);
    expect_read(RegRespState, 32'd0, "RESP_RESET clears the stream state");
    stream.delete();
    send_segment(message(TypeDone, DoneLength, 64'h56, 0, 0, 0), 6, 1'b0, 1'b0);

    // a udp payload beat is no response
    @(negedge clk);
    pbeat = '0;
    pbeat.valid = 1'b1;
    pbeat.pay = 1'b1;
    pbeat.pay_first = 1'b1;
    pbeat.pay_last = 1'b1;
    pbeat.pay_end = 3'd7;
    pbeat.kind = PayUdp;
    pbeat.data = {8'h00, 8'h00, 8'h00, 8'h00, 8'h00, TypeDone, 8'h00, 8'd8};
    @(negedge clk);
    pbeat = '0;
    repeat (8) @(negedge clk);

    check(expected.size() == 0, "every predicted response seen");
    expect_read(RegResponses, 32'(responses_seen), "CNT_RESPONSES counts every response");
    check(responses_seen > 100, "random traffic gave responses");

    // reset in the middle of a segment, with an access waiting in the release cycle
    repeat (HeaderBeats) @(negedge clk);
    pbeat = '0;
    pbeat.valid = 1'b1;
    pbeat.pay = 1'b1;
    pbeat.pay_first = 1'b1;
    pbeat.pay_start = 3'd2;
    pbeat.kind = PayTcp;
    pbeat.data = {8'h00, 8'h00, 8'h00, TypeFill, 8'h00, 8'd24, 8'h00, 8'h00};
    segment.valid = 1'b1;
    @(negedge clk);
    segment = '0;
    pbeat.pay_first = 1'b0;
    pbeat.pay_start = 3'd0;
    @(negedge clk);
    rst_n = 1'b0;
    pbeat = '0;
    repeat (2) @(negedge clk);
    rst_n   = 1'b1;
    reg_req = '{valid: 1'b1, write: 1'b0, addr: RegValid, wdata: '0, wstrb: 4'h0};
    #1;
    check(!reg_rsp.ack, "no access answered in the cycle reset is released");
    @(negedge clk);
    #1;
    check(reg_rsp.ack && !reg_rsp.err && reg_rsp.rdata == '0,
          "first access after reset answered with the templates cleared");
    @(negedge clk);
    reg_req = '0;
    expect_read(RegRespState, 32'd0, "stream state cleared by reset");
    expect_read(RegResponses, 32'd0, "counters cleared by reset");
    repeat (10) @(negedge clk);

    $display("resp_decoder: %0d responses, %0d checks, %0d errors", responses_seen, checks, errors);
    if (errors == 0) $display("TEST resp_decoder PASSED");
    else $display("TEST resp_decoder FAILED");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $error("watchdog: test did not end");
    $finish;
  end

endmodule
