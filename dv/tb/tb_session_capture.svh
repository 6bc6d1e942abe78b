// Orders behind segments that cross the receive pointer. Each order acknowledges the end of the last good segment
// that covered the pointer, and the capture check recomputes the same from the venue's frames.
task automatic test_session_trim_ack();
  logic [63:0] id;
  logic [31:0] pointer = session_recv_start;
  string tags[4] = '{"r0", "r1", "r2", "r3"};
  string earlier[4] = '{"", "", "r2_bad", "r3_dup"};
  int skips[4] = '{0, 7, 30, 100};
  session_start("session_trim_ack.txt");
  foreach (tags[k]) begin
    session_fire(0, id, $sformatf("buy before %s", tags[k]));
    session_expect_id(id, k, 0, tags[k]);
    if (order_ack(last_order()) !== pointer)
      fail($sformatf("buy before %s acknowledges %h, expected %h", tags[k], order_ack(last_order()), pointer));
    if (pointer - frame_seq(tags[k]) != 32'(skips[k]))
      fail($sformatf("%s starts %0d bytes below the pointer", tags[k], pointer - frame_seq(tags[k])));
    if (earlier[k] != "") session_send(earlier[k], 250);
    session_send(tags[k], 250);
    pointer = trim_end(tags[k]);
    trim_expect(longint'(Clip) * (k + 1), 0, 0, pointer, tags[k]);
    expect_free('1, tags[k]);
  end
  session_fire(0, id, "last buy");
  if (order_ack(last_order()) !== session_recv_end)
    fail($sformatf("last buy acknowledges %h, expected %h", order_ack(last_order()), session_recv_end));
  reg_expect("session", "SEG_IN_ORDER", 1);
  reg_expect("session", "SEG_TRIMMED", 4);
  reg_expect("session", "SEG_DUPLICATE", 1);
  reg_expect("session", "SEG_DROPPED", 1);
  expect_halt(0, "trimmed segments before orders");
  expect_recv(session_recv_end, "trimmed segments before orders");
  session_finish("acknowledgments over trimmed segments");
endtask
