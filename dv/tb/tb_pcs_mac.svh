// lock loss on port 0, returns the outage in remote fault blocks
task automatic findings_outage(input int bubbles, output longint outage, input bit clear_while_down = 0);
  longint blocks_before = 0;
  bit lost = 0;
  // a try that straddles two 64-header windows keeps the lock, so it is repeated
  for (int attempt = 0; attempt < 4 && !lost; attempt++) begin
    longint slips_before = slips_seen[0];
    blocks_before = tx_decoder[0].remote_fault_blocks;
    @(posedge clk);
    serdes[0].inject_bad_sh(16);
    for (int i = 0; i < 24 && !lost; i++) begin
      @(posedge clk);
      #(ClockPeriodNs * 0.1);
      if (slips_seen[0] != slips_before) begin
        // 65 bits on top of the slip find the boundary again at once, so the outage does not depend on the data
        serdes[0].misalign(65);
        serdes[0].bubbles(bubbles);
        lost = 1;
      end
    end
    if (!lost) repeat (150) @(posedge clk);
  end
  if (!lost) begin
    fail("port 0 kept its lock after four tries");
    outage = 0;
    return;
  end
  if (clear_while_down) begin
    logic [7:0] count;
    logic [31:0] status;
    read_fault_count(0, 0, count);
    clear_with_count(0, 0, count);
    reg_read("pcs", "STATUS", status, 0);
    if (status[0] !== 1'b0) fail("CR-1: the link came up before the clear, so the clear did not meet a down link");
    expect_fault(0, 0, 1, "CR-1 clear with the current count while the link is down");
  end
  wait_lock(0);
  repeat (30) @(posedge clk);
  outage = longint'(tx_decoder[0].remote_fault_blocks - blocks_before);
endtask

// CR-1: an outage of exactly 256 cycles counts once, so the count read before it no longer clears
task automatic test_review_cr1_link_loss_count();
  logic [7:0] count_before;
  logic [7:0] count_after;
  longint outage0;
  longint outage;
  int base;
  review_start();
  reg_write("decoder", "MASK_0", 32'h01, 0);
  for (int channel = 0; channel < 16; channel++) clear_fault(0, channel);
  reg_expect("decoder", "FAULT", 0, 0);

  review_send(FutPort, '{futures(0, 980, 50)});
  base = orders_seen();
  review_send(FutPort, '{futures(1, 992, 40)});
  expect_one_order(base, 0, 993, "CR-1 link up");
  review_send(FutPort, '{futures(1, 1010, 40)});

  // the length of an outage with 20 bubbles
  read_fault_count(0, 0, count_before);
  findings_outage(20, outage0);
  read_fault_count(0, 0, count_after);
  if (count_after != count_before + 8'd1) fail($sformatf("CR-1: fault count %0d after an outage of %0d cycles, %0d before",
                                                         count_after, outage0, count_before));
  if (outage0 <= 20 || outage0 >= 256) fail($sformatf("CR-1: an outage with 20 bubbles of %0d cycles", outage0));
  estimator_price(0, SlotA, 500);
  clear_with_count(0, 0, count_after);
  expect_fault(0, 0, 0, "CR-1 clear after the short outage");

  // exactly 256 cycles, a multiple of the count's range
  read_fault_count(0, 0, count_before);
  findings_outage(256 - int'(outage0) + 20, outage);
  if (outage != 256) fail($sformatf("CR-1: the outage took %0d cycles, the test needs 256", outage));
  read_fault_count(0, 0, count_after);
  if (count_after != count_before + 8'd1)
    fail($sformatf("CR-1: fault count %0d after a 256-cycle outage, %0d before, expected one more", count_after,
                   count_before));
  reg_expect("decoder", "FAULT", 32'hFFFF, 0);
  clear_with_count(0, 0, count_before);
  expect_fault(0, 0, 1, "CR-1 clear with the count read before the outage");
  base = orders_seen();
  review_send(FutPort, '{futures(1, 992, 40)});
  review_send(FutPort, '{futures(1, 1010, 40)});
  expect_no_order(base, "CR-1 after the refused clear");

  estimator_price(0, SlotA, 500);
  clear_with_count(0, 0, count_after);
  expect_fault(0, 0, 0, "CR-1 clear with the current count");
  review_send(FutPort, '{futures(1, 992, 40)});
  expect_one_order(base, 0, 993, "CR-1 after the good clear");
  review_send(FutPort, '{futures(1, 1010, 40)});

  // a clear acknowledged while the link is down is refused, even with the current count
  read_fault_count(0, 0, count_before);
  findings_outage(400, outage, 1);
  read_fault_count(0, 0, count_after);
  if (count_after != count_before + 8'd1) fail($sformatf("CR-1: fault count %0d after a long outage, %0d before", count_after,
                                                         count_before));
  expect_fault(0, 0, 1, "CR-1 after the outage with a refused clear");
  base = orders_seen();
  review_send(FutPort, '{futures(1, 992, 40)});
  review_send(FutPort, '{futures(1, 1010, 40)});
  expect_no_order(base, "CR-1 after the clear while down");
  estimator_price(0, SlotA, 500);
  clear_with_count(0, 0, count_after);
  expect_fault(0, 0, 0, "CR-1 clear after relock");
  collect_records();
  note($sformatf("CR-1 outages of %0d and 256 cycles checked", outage0));
endtask
