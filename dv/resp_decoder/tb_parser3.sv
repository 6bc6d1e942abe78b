module tb_parser3;
  import lpt_pkg::*;

  localparam logic [13:0] RegFrames = 14'h010;
  localparam logic [13:0] RegAccepted = 14'h014;
  localparam logic [13:0] RegDropEthertype = 14'h018;
  localparam logic [13:0] RegDropProtocol = 14'h028;
  localparam logic [13:0] RegDropTcp = 14'h02C;
  localparam logic [13:0] RegDropGroup = 14'h038;
  localparam logic [13:0] RegGroup0 = 14'h1008;
  localparam logic [31:0] LocalIp = 32'h0A00_0001;
  localparam logic [31:0] RemoteIp = 32'h0A00_0002;
  localparam logic [15:0] LocalPort = 16'd40000;
  localparam logic [15:0] RemotePort = 16'd9000;
  localparam logic [31:0] Expected = 32'h1000;

  logic clk;
  logic rst_n;
  beat_t beat;
  sess_cfg_t session;
  pbeat_t [1:0] pbeat;
  vflag_t [1:0] flag;
  seg_hdr_t [1:0] segment;
  reg_req_t [1:0] reg_req;
  reg_rsp_t [1:0] reg_rsp;

  // the same frames into port 3 and, for comparison, port 2
  lpt_hdr_parser #(
      .Port(OrderPort1)
  ) u_port3 (
      .clk      (clk),
      .rst_ni   (rst_n),
      .beat_i   (beat),
      .pbeat_o  (pbeat[0]),
      .flag_o   (flag[0]),
      .session_i(session),
      .segment_o(segment[0]),
      .reg_req_i(reg_req[0]),
      .reg_rsp_o(reg_rsp[0])
  );

  lpt_hdr_parser #(
      .Port(FutPort)
  ) u_port2 (
      .clk      (clk),
      .rst_ni   (rst_n),
      .beat_i   (beat),
      .pbeat_o  (pbeat[1]),
      .flag_o   (flag[1]),
      .session_i(session),
      .segment_o(segment[1]),
      .reg_req_i(reg_req[1]),
      .reg_rsp_o(reg_rsp[1])
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors;
  int checks;

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // payload beats and segment headers seen on each port
  int pay_beats[2];
  int segments[2];
  int flags[2];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int index = 0; index < 2; index++) begin
        if (pbeat[index].valid && pbeat[index].pay) begin
          pay_beats[index]++;
          if (index == 0)
            check(pbeat[index].kind == PayTcp, "port 3 payload is a session segment's");
        end
        if (segment[index].valid) segments[index]++;
        if (flag[index].valid) flags[index]++;
      end
    end
  end

  typedef byte unsigned bytes_t[$];

  function automatic logic [15:0] fold(logic [31:0] sum);
    sum = {16'd0, sum[15:0]} + {16'd0, sum[31:16]};
    sum = {16'd0, sum[15:0]} + {16'd0, sum[31:16]};
    return sum[15:0];
  endfunction

  function automatic logic [31:0] sum_words(bytes_t data, int first, int count);
    logic [31:0] sum;
    sum = '0;
    for (int index = 0; index < count; index += 2) begin
      sum += {data[first+index], (index + 1 < count) ? data[first+index+1] : 8'd0};
    end
    return sum;
  endfunction

  // Ethernet, IPv4 and a TCP or UDP header with correct checksums, then the payload
  function automatic bytes_t frame(logic [15:0] ethertype, logic [7:0] protocol,
                                   logic [31:0] source, logic [15:0] source_port, int payload);
    bytes_t data;
    int total;
    int l4;
    logic [15:0] checksum;
    total = 20 + (protocol == 8'd6 ? 20 : 8) + payload;
    for (int index = 0; index < 14 + total; index++) data.push_back(8'(index));
    for (int index = 0; index < 6; index++) data[index] = 8'h02;
    {data[12], data[13]} = ethertype;
    data[14] = 8'h45;
    data[15] = 8'h00;
    {data[16], data[17]} = 16'(total);
    {data[18], data[19], data[20], data[21]} = 32'h0000_4000;
    data[22] = 8'd64;
    data[23] = protocol;
    {data[24], data[25]} = 16'd0;
    {data[26], data[27], data[28], data[29]} = source;
    {data[30], data[31], data[32], data[33]} = LocalIp;
    checksum = ~fold(sum_words(data, 14, 20));
    {data[24], data[25]} = checksum;
    l4 = 34;
    {data[l4], data[l4+1]} = source_port;
    {data[l4+2], data[l4+3]} = LocalPort;
    if (protocol == 8'd6) begin
      {data[l4+4], data[l4+5], data[l4+6], data[l4+7]} = Expected;
      {data[l4+8], data[l4+9], data[l4+10], data[l4+11]} = 32'd0;
      data[l4+12] = 8'h50;
      data[l4+13] = 8'h18;
      {data[l4+16], data[l4+17]} = 16'd0;
      {data[l4+18], data[l4+19]} = 16'd0;
      checksum =
          ~fold(sum_words(data, l4, total - 20) + sum_words(data, 26, 8) + 32'd6 + 32'(total - 20));
      {data[l4+16], data[l4+17]} = checksum;
    end else begin
      {data[l4+4], data[l4+5]} = 16'(total - 20);
      {data[l4+6], data[l4+7]} = 16'd0;
    end
    return data;
  endfunction

  logic [FrameIdW-1:0] frame_id;

  task automatic send(bytes_t data);
    int beats;
    beats = (data.size() + 4 + 7) / 8;
    frame_id = frame_id + 1'b1;
    for (int index = 0; index < 4; index++) data.push_back(8'hFC);
    for (int index = 0; index < beats; index++) begin
      @(negedge clk);
      beat = '0;
      beat.valid = 1'b1;
      beat.sof = index == 0;
      beat.eof = index == beats - 1;
      beat.frame_id = frame_id;
      for (int lane = 0; lane < 8; lane++) begin
        if (8 * index + lane < data.size()) begin
          beat.data[8*lane+:8] = data[8*index+lane];
          beat.keep[lane] = 1'b1;
        end
      end
    end
    @(negedge clk);
    beat = '0;
    repeat (12) @(negedge clk);
  endtask

  // register bus acknowledged in the cycle after the request
  task automatic reg_read(input int index, input logic [13:0] addr, output logic [31:0] rdata,
                          output bit err);
    @(negedge clk);
    reg_req[index] = '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0, wstrb: 4'h0};
    @(negedge clk);
    check(reg_rsp[index].ack, "parser acknowledge");
    rdata = reg_rsp[index].rdata;
    err   = reg_rsp[index].err;
    @(negedge clk);
    reg_req = '0;
  endtask

  task automatic expect_count(int index, logic [13:0] addr, logic [31:0] value, string what);
    logic [31:0] rdata;
    bit err;
    reg_read(index, addr, rdata, err);
    check(!err && rdata == value, $sformatf(
          "port %0d %s: %0d, expected %0d", index == 0 ? 3 : 2, what, rdata, value));
  endtask

  initial begin
    logic [31:0] rdata;
    bit err;
    errors = 0;
    checks = 0;
    frame_id = '0;
    beat = '0;
    reg_req = '0;
    session = '{
        enable: 1'b1,
        halted: 1'b0,
        expected: Expected,
        local_ip: LocalIp,
        remote_ip: RemoteIp,
        local_port: LocalPort,
        remote_port: RemotePort
    };
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // the session's segment, a foreign segment, a udp frame and a frame that is not ipv4
    send(frame(16'h0800, 8'd6, RemoteIp, RemotePort, 30));
    send(frame(16'h0800, 8'd6, RemoteIp + 1, RemotePort, 30));
    send(frame(16'h0800, 8'd6, RemoteIp, RemotePort + 1, 12));
    send(frame(16'h0800, 8'd17, RemoteIp, RemotePort, 40));
    send(frame(16'h0806, 8'd6, RemoteIp, RemotePort, 30));
    send(frame(16'h0800, 8'd1, RemoteIp, RemotePort, 30));

    // a disabled session admits nothing
    session.enable = 1'b0;
    send(frame(16'h0800, 8'd6, RemoteIp, RemotePort, 30));
    session.enable = 1'b1;

    check(pay_beats[0] == 5 && pay_beats[1] == 5, "payload beats of the one admitted segment");
    check(segments[0] == 1 && segments[1] == 1, "one segment header on each port");
    check(flags[0] == 0 && flags[1] == 0, "no tcp checksum flag");
    expect_count(0, RegFrames, 32'd7, "FRAMES");
    expect_count(0, RegAccepted, 32'd1, "ACCEPTED");
    expect_count(0, RegDropTcp, 32'd3, "DROP_TCP");
    expect_count(0, RegDropProtocol, 32'd2, "DROP_PROTOCOL");
    expect_count(0, RegDropEthertype, 32'd1, "DROP_ETHERTYPE");
    expect_count(0, RegDropGroup, 32'd0, "DROP_GROUP");
    expect_count(1, RegDropProtocol, 32'd1, "DROP_PROTOCOL");
    expect_count(1, RegDropGroup, 32'd1, "DROP_GROUP");

    // port 3 has no group table
    reg_read(0, RegGroup0, rdata, err);
    check(err, "group entry of port 3 answers err");
    reg_read(1, RegGroup0, rdata, err);
    check(!err, "group entry of port 2 answers");

    $display("parser3: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST parser3 PASSED");
    else $display("TEST parser3 FAILED");
    $finish;
  end

  initial begin
    repeat (20000) @(posedge clk);
    $error("watchdog: test did not end");
    $finish;
  end

endmodule
