// session registers: byte strobes, reads without side effects, counters kept
// by writes to other registers
task automatic test_session_registers();
  logic [63:0] id;
  logic [31:0] counted;
  logic [31:0] value;
  logic [1:0] resp;

  session_start("session_segments.txt");
  for (int k = 0; k < 3; k++) session_fire(0, id, "buy");
  session_send("s1");
  expect_position(1, 14, 0, "first segment");

  // counters change only through COUNTER_CLEAR
  reg_read("session", "SEG_IN_ORDER", counted);
  if (counted == 0) fail("no in-order segment counted");
  reg_write("session", "CONTROL", 1);
  reg_write("session", "REMOTE_IP", SessionRemoteIp);
  reg_expect("session", "SEG_IN_ORDER", counted);

  // a read leaves the register it reads as it was
  reg_write("session", "LOCAL_IP", SessionLocalIp);
  reg_write("session", "REMOTE_IP", SessionRemoteIp);
  reg_expect("session", "LOCAL_IP", SessionLocalIp);
  reg_expect("session", "LOCAL_IP", SessionLocalIp);
  reg_expect("session", "CONTROL", 1, 0, 32'h1);
  reg_expect("session", "CONTROL", 1, 0, 32'h1);

  // byte strobes on the enable bit
  u_axil.write_strb(reg_addr("session", "CONTROL"), 32'h0000_0000, 4'b0010, resp);
  if (resp !== 2'b00) fail($sformatf("strobed CONTROL write answered %b", resp));
  reg_expect("session", "CONTROL", 1, 0, 32'h1);
  u_axil.write_strb(reg_addr("session", "CONTROL"), 32'h0000_0100, 4'b0001, resp);
  if (resp !== 2'b00) fail($sformatf("strobed CONTROL write answered %b", resp));
  reg_expect("session", "CONTROL", 0, 0, 32'h1);
  reg_write("session", "CONTROL", 1);
  reg_expect("session", "CONTROL", 1, 0, 32'h1);

  // the session still follows after the accesses
  session_send("s2");
  expect_position(2, 13, 0, "second segment");
  reg_read("session", "SEG_IN_ORDER", value);
  if (value != counted + 1) fail($sformatf("SEG_IN_ORDER %0d, expected %0d", value, counted + 1));
  session_finish("registers");
endtask
