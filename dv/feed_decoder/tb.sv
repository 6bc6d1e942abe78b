module tb;

  import lpt_pkg::*;
  import dectb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic link_up = 1'b1;
  pbeat_t pbeat = '0;
  vbus_t vbus = '0;
  vsb_t vsb = '0;
  logic loaded = 1'b0;
  int cycle = -1;
  int next_beat = 0;
  int next_verdict = 0;
  int next_scoreboard = 0;
  int next_link = 0;
  int next_reset = 0;
  string vectors;
  string test;
  logic [1:0] calibrated;
  int latency [2];
  int errors [2];

  always #1 clk = ~clk;

  dectb_port #(.Port(0)) u_port0 (
    .clk         (clk),
    .rst_ni      (rst_n),
    .pbeat_i     (pbeat),
    .vbus_i      (vbus),
    .vsb_i       (vsb),
    .link_up_i   (link_up),
    .loaded_i    (loaded),
    .calibrated_o(calibrated[0]),
    .latency_o   (latency[0]),
    .errors_o    (errors[0])
  );

  dectb_port #(.Port(2)) u_port2 (
    .clk         (clk),
    .rst_ni      (rst_n),
    .pbeat_i     (pbeat),
    .vbus_i      (vbus),
    .vsb_i       (vsb),
    .link_up_i   (link_up),
    .loaded_i    (loaded),
    .calibrated_o(calibrated[1]),
    .latency_o   (latency[1]),
    .errors_o    (errors[1])
  );

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "+vectors=DIR is missing");
    if (!$value$plusargs("test=%s", test)) test = "feed_decoder";
  end

  // inputs of the cycle that begins at this edge
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle == ResetEnd) rst_n <= 1'b1;
    if (loaded) begin
      if (next_beat < beats.size() && beats[next_beat].cyc == cycle) begin
        pbeat <= beats[next_beat].beat;
        next_beat++;
      end else begin
        pbeat <= '0;
      end
      if (next_verdict < verdicts.size() && verdicts[next_verdict].cyc == cycle) begin
        vbus <= verdicts[next_verdict].vbus;
        next_verdict++;
      end else begin
        vbus <= '0;
      end
      if (next_scoreboard < scoreboards.size() && scoreboards[next_scoreboard].cyc == cycle) begin
        vsb <= scoreboards[next_scoreboard].vsb;
        next_scoreboard++;
      end
      if (next_link < links.size() && links[next_link].cyc == cycle) begin
        link_up <= links[next_link].level;
        next_link++;
      end
      if (next_reset < resets.size() && resets[next_reset].cyc == cycle) begin
        rst_n <= resets[next_reset].level;
        next_reset++;
      end
    end
  end

  // vectors for the measured access latency, then the end of the test
  always @(negedge clk) begin
    if (!loaded && calibrated == 2'b11) begin
      if (latency[0] != latency[1]) $fatal(1, "ports answer in %0d and %0d cycles", latency[0],
                                           latency[1]);
      if (latency[0] > MaxLatency) begin
        $error("TEST %s FAILED: register access latency %0d", test, latency[0]);
        $finish;
      end
      load_stimulus($sformatf("%s/stim_%0d.txt", vectors, latency[0]));
      load_expected($sformatf("%s/exp_%0d_p0.txt", vectors, latency[0]), 0);
      load_expected($sformatf("%s/exp_%0d_p2.txt", vectors, latency[0]), 1);
      if (beats.size() != 0 && beats[0].cyc <= cycle + 1) $fatal(1, "stimulus starts too early");
      $display("register access latency %0d cycles, %0d beats, %0d records, %0d responses expected",
               latency[0], beats.size(), records[0].size(), responses[1].size());
      loaded = 1'b1;
    end
    if (loaded && cycle == end_cycle) finish_test();
    if (cycle > 2000 && !loaded) begin
      $error("TEST %s FAILED: calibration read not acknowledged", test);
      $finish;
    end
  end

  task automatic finish_test();
    int total;
    total = u_port0.leftover() + u_port2.leftover();
    if (total == 0) begin
      $display("TEST %s PASSED (%0d cycles)", test, cycle);
    end else begin
      $display("TEST %s FAILED with %0d errors", test, total);
      $error("TEST %s FAILED", test);
    end
    $finish;
  endtask

endmodule
