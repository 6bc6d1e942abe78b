  string TestNames[$] = '{
      "reset_values",
      "disabled_failure",
      "failover_causes",
      "no_standby",
      "link_down_target",
      "standby_failure",
      "both_fail",
      "switch_timing",
      "refused_commands",
      "same_cycle_switch",
      "failure_after_switch",
      "switch_after_failover",
      "same_cycle_standby",
      "same_cycle_halt_clear",
      "enable_edge",
      "down_failure_ignored",
      "disable_masks",
      "reset_mid_failover"
  };

  task automatic run_test(string name);
    case (name)
      "reset_values": reset_values();
      "disabled_failure": disabled_failure();
      "failover_causes": failover_causes();
      "no_standby": no_standby();
      "link_down_target": link_down_target();
      "standby_failure": standby_failure();
      "both_fail": both_fail();
      "switch_timing": switch_timing();
      "refused_commands": refused_commands();
      "same_cycle_switch": same_cycle_switch();
      "failure_after_switch": failure_after_switch();
      "switch_after_failover": switch_after_failover();
      "same_cycle_standby": same_cycle_standby();
      "same_cycle_halt_clear": same_cycle_halt_clear();
      "enable_edge": enable_edge();
      "down_failure_ignored": down_failure_ignored();
      "disable_masks": disable_masks();
      "reset_mid_failover": reset_mid_failover();
      default: check(0, "unknown test");
    endcase
  endtask

  task automatic reset_values();
    int start = cyc;
    logic [13:0] counters[7] = '{RegFailovers0, RegFailovers1, RegDown0, RegDown1, RegSwitches,
                                 RegRefused, RegDropped};
    logic [13:0] unmapped[4] = '{14'h00C, 14'h02C, 14'h100, 14'h3FFC};
    logic [31:0] value;
    bit err;
    int ack_cycle;
    expect_fo(cyc - 1, '0);
    expect_reg(RegControl, 0);
    expect_reg(RegStatus, status_word(Active, Down, 0, 0, 0, 0, 1));
    expect_reg(RegCommand, 0);
    foreach (counters[i]) expect_reg(counters[i], 0);
    link_up = 1'b0;
    next_cycle();
    expect_reg(RegStatus, status_word(Active, Down, 0, 0, 0, 0, 0));
    foreach (unmapped[i]) begin
      reg_access(0, unmapped[i], 0, 0, value, err, ack_cycle);
      check(err, $sformatf("unmapped offset %03x answered without err", unmapped[i]));
    end
    reg_access(1, RegStatus, '1, 4'hF, value, err, ack_cycle);
    check(!err, "write to STATUS answered err");
    expect_reg(RegStatus, status_word(Active, Down, 0, 0, 0, 0, 0));
    // CONTROL takes byte strobe 0 only
    reg_access(1, RegControl, 32'h1, 4'hE, value, err, ack_cycle);
    expect_reg(RegControl, 0);
    for (int x = start - 4; x < cyc; x++) expect_fo(x, '0);
    expect_no_event(start - 4, cyc);
  endtask

  task automatic disabled_failure();
    int d;
    int start = cyc;
    for (int cause = 1; cause <= 6; cause++) begin
      d = cyc + 2;
      fail_at(0, cause, d);
      settle();
      expect_fo(d, fo_value(0, 0, 0, 2'b00, 2'b00));
      expect_fo(d + 1, fo_value(0, 0, 0, 2'b00, 2'b00));
    end
    expect_reg(RegStatus, status_word(Active, Down, 0, 0, 0, 0, 1));
    expect_reg(RegDown0, 0);
    expect_no_event(start, cyc);
  endtask

  // every cause on each session as the active one, with the other standby
  task automatic failover_causes();
    int d;
    int effect;
    for (int session = 0; session < NumSessions; session++) begin
      for (int cause = 1; cause <= 6; cause++) begin
        int other = 1 - session;
        do_reset();
        enable_failover(1);
        command(OpStandby, 1, effect);
        if (session == 1) command(OpSwitch, 1, effect);
        settle();
        // a link loss of session 1 leaves session 0 as a target that needs no link
        link_up = !(session == 1 && cause == 6);
        d = cyc + 3;
        fail_at(session, cause, d);
        settle();
        expect_fo(d - 1, fo_value(1, 1'(session), 0, 2'b00, 2'b00));
        expect_fo(d, fo_value(1, 1'(session), 0, 2'(1 << session), 2'b00));
        expect_fo(d + 1, fo_value(1, 1'(other), 0, 2'b00, 2'(1 << session)));
        expect_fo(d + 5, fo_value(1, 1'(other), 0, 2'b00, 2'(1 << session)));
        expect_no_event(d - 2, d + 1);
        expect_event(d + 2, EvSessionDown, down_data(session, cause, Active));
        expect_event(d + 3, EvFailover, pair_data(session, other));
        expect_no_event(d + 4, d + 10);
        expect_reg(RegStatus, status_word(session == 0 ? Down : Active, session == 0 ? Active : Down,
                                          1'(other), 0, session == 0 ? cause : 0,
                                          session == 1 ? cause : 0, link_up));
        expect_reg(session == 0 ? RegFailovers0 : RegFailovers1, 1);
        expect_reg(session == 0 ? RegFailovers1 : RegFailovers0, 0);
        expect_reg(session == 0 ? RegDown0 : RegDown1, 1);
        expect_reg(session == 0 ? RegDown1 : RegDown0, 0);
        expect_reg(RegSwitches, session);
        expect_reg(RegRefused, 0);
      end
    end
  endtask

  task automatic no_standby();
    int d;
    int m;
    enable_failover(1);
    d = cyc + 2;
    fail_at(0, FailGap, d);
    settle();
    expect_fo(d, fo_value(1, 0, 0, 2'b01, 2'b10));
    expect_fo(d + 1, fo_value(1, 0, 1, 2'b00, 2'b11));
    expect_event(d + 2, EvSessionDown, down_data(0, FailGap, Active));
    expect_event(d + 3, EvNoStandby, 48'({2'(Down), 7'd0, 1'b0}));
    expect_no_event(d + 4, d + 10);
    expect_reg(RegStatus, status_word(Down, Down, 0, 1, FailGap, 0, 1));

    // no session to clear the halt for
    command(OpHaltClear, 0, m);
    settle();
    expect_fo(m + 1, fo_value(1, 0, 1, 2'b00, 2'b11));
    expect_event(m + 2, EvSwitchRefused, refused_data(OpHaltClear, 0, Down, ReasonNoActive));

    // recovery: standby, switch, clear
    command(OpStandby, 1, m);
    settle();
    expect_fo(m, fo_value(1, 0, 1, 2'b00, 2'b11));
    expect_fo(m + 1, fo_value(1, 0, 1, 2'b00, 2'b01));
    expect_event(m + 2, EvSessionStandby, 48'(1));
    command(OpSwitch, 1, m);
    settle();
    expect_fo(m, fo_value(1, 0, 1, 2'b00, 2'b01));
    expect_fo(m + 1, fo_value(1, 1, 1, 2'b00, 2'b01));
    expect_event(m + 2, EvHostSwitch, pair_data(0, 1));
    expect_reg(RegStatus, status_word(Down, Active, 1, 1, FailGap, 0, 1));
    command(OpHaltClear, 0, m);
    settle();
    expect_fo(m, fo_value(1, 1, 1, 2'b00, 2'b01));
    expect_fo(m + 1, fo_value(1, 1, 0, 2'b00, 2'b01));
    expect_no_event(m, m + 8);
    expect_reg(RegStatus, status_word(Down, Active, 1, 0, FailGap, 0, 1));
    expect_reg(RegSwitches, 1);
    expect_reg(RegRefused, 1);

    // a clear without a halt does nothing
    command(OpHaltClear, 1, m);
    settle();
    expect_no_event(m, m + 8);
    expect_reg(RegRefused, 1);
  endtask

  task automatic link_down_target();
    int d;
    int m;
    enable_failover(1);
    command(OpStandby, 1, m);
    settle();
    link_up = 1'b0;
    command(OpSwitch, 1, m);
    settle();
    expect_event(m + 2, EvSwitchRefused, refused_data(OpSwitch, 1, Standby, ReasonLinkDown));
    expect_fo(m + 1, fo_value(1, 0, 0, 2'b00, 2'b00));
    d = cyc + 2;
    fail_at(0, FailTimeout, d);
    settle();
    expect_fo(d + 1, fo_value(1, 0, 1, 2'b00, 2'b01));
    expect_event(d + 2, EvSessionDown, down_data(0, FailTimeout, Active));
    expect_event(d + 3, EvNoStandby, 48'({2'(Standby), 7'd0, 1'b0}));
    expect_reg(RegStatus, status_word(Down, Standby, 0, 1, FailTimeout, 0, 0));
    link_up = 1'b1;
    command(OpSwitch, 1, m);
    settle();
    expect_event(m + 2, EvHostSwitch, pair_data(0, 1));
    expect_fo(m + 1, fo_value(1, 1, 1, 2'b00, 2'b01));
    expect_reg(RegFailovers0, 0);
    expect_reg(RegRefused, 1);
  endtask

  task automatic standby_failure();
    int d;
    int m;
    enable_failover(1);
    command(OpStandby, 1, m);
    settle();
    d = cyc + 2;
    fail_at(1, FailReset, d);
    settle();
    expect_fo(d, fo_value(1, 0, 0, 2'b10, 2'b00));
    expect_fo(d + 1, fo_value(1, 0, 0, 2'b00, 2'b10));
    expect_event(d + 2, EvSessionDown, down_data(1, FailReset, Standby));
    expect_no_event(d + 3, d + 10);
    expect_reg(RegStatus, status_word(Active, Down, 0, 0, 0, FailReset, 1));
    expect_reg(RegDown1, 1);
    expect_reg(RegFailovers0, 0);
    expect_reg(RegFailovers1, 0);
  endtask

  task automatic both_fail();
    int d;
    int m;
    enable_failover(1);
    command(OpStandby, 1, m);
    settle();
    d = cyc + 2;
    fail_at(0, FailClose, d);
    fail_at(1, FailLink, d);
    settle();
    expect_fo(d, fo_value(1, 0, 0, 2'b11, 2'b00));
    expect_fo(d + 1, fo_value(1, 0, 1, 2'b00, 2'b11));
    expect_event(d + 2, EvSessionDown, down_data(0, FailClose, Active));
    expect_event(d + 3, EvSessionDown, down_data(1, FailLink, Standby));
    expect_event(d + 4, EvNoStandby, 48'({2'(Standby), 7'd0, 1'b0}));
    expect_no_event(d + 5, d + 10);
    expect_reg(RegStatus, status_word(Down, Down, 0, 1, FailClose, FailLink, 1));
    expect_reg(RegDown0, 1);
    expect_reg(RegDown1, 1);
  endtask

  // the new active session is seen from m + 1, with failover enabled or not
  task automatic switch_timing();
    int m;
    for (int enabled = 0; enabled < 2; enabled++) begin
      do_reset();
      if (enabled) enable_failover(1);
      command(OpStandby, 1, m);
      settle();
      expect_fo(m, fo_value(1'(enabled), 0, 0, 2'b00, enabled ? 2'b10 : 2'b00));
      expect_fo(m + 1, fo_value(1'(enabled), 0, 0, 2'b00, 2'b00));
      expect_event(m + 2, EvSessionStandby, 48'(1));
      command(OpSwitch, 1, m);
      settle();
      expect_fo(m, fo_value(1'(enabled), 0, 0, 2'b00, 2'b00));
      expect_fo(m + 1, fo_value(1'(enabled), 1, 0, 2'b00, 2'b00));
      expect_event(m + 2, EvHostSwitch, pair_data(0, 1));
      expect_reg(RegStatus, status_word(Standby, Active, 1, 0, 0, 0, 1));
      command(OpSwitch, 0, m);
      settle();
      expect_fo(m, fo_value(1'(enabled), 1, 0, 2'b00, 2'b00));
      expect_fo(m + 1, fo_value(1'(enabled), 0, 0, 2'b00, 2'b00));
      expect_event(m + 2, EvHostSwitch, pair_data(1, 0));
      expect_reg(RegStatus, status_word(Active, Standby, 0, 0, 0, 0, 1));
      expect_reg(RegSwitches, 2);
    end
  endtask

  task automatic refused_commands();
    int m;
    enable_failover(1);
    command(OpSwitch, 1, m);
    settle();
    expect_event(m + 2, EvSwitchRefused, refused_data(OpSwitch, 1, Down, ReasonNotStandby));
    command(OpStandby, 0, m);
    settle();
    expect_event(m + 2, EvSwitchRefused, refused_data(OpStandby, 0, Active, ReasonNotDown));
    command(OpSwitch, 0, m);
    settle();
    expect_event(m + 2, EvSwitchRefused, refused_data(OpSwitch, 0, Active, ReasonNotStandby));
    command(OpStandby, 1, m);
    settle();
    command(OpStandby, 1, m);
    settle();
    expect_event(m + 2, EvSwitchRefused, refused_data(OpStandby, 1, Standby, ReasonNotDown));
    // a write without byte strobe 0 gives no command
    begin
      logic [31:0] value;
      bit err;
      int ack_cycle;
      reg_access(1, RegCommand, 32'h12, 4'hE, value, err, ack_cycle);
      settle();
      expect_no_event(ack_cycle, ack_cycle + 8);
    end
    expect_reg(RegStatus, status_word(Active, Standby, 0, 0, 0, 0, 1));
    expect_reg(RegRefused, 4);
    expect_reg(RegSwitches, 0);
  endtask

  // failure with d = m: the failure acts alone and the switch is refused
  task automatic same_cycle_switch();
    int m;
    int d;
    enable_failover(1);
    command(OpStandby, 1, m);
    settle();
    d = cyc + 2;
    fail_at(0, FailLost, d);
    command(OpSwitch, 1, m);
    check(m == d, $sformatf("switch effect %0d, failure %0d", m, d));
    settle();
    expect_fo(d, fo_value(1, 0, 0, 2'b01, 2'b00));
    expect_fo(d + 1, fo_value(1, 1, 0, 2'b00, 2'b01));
    expect_event(d + 2, EvSessionDown, down_data(0, FailLost, Active));
    expect_event(d + 3, EvFailover, pair_data(0, 1));
    expect_event(d + 4, EvSwitchRefused, refused_data(OpSwitch, 1, Standby, ReasonFailure));
    expect_no_event(d + 5, d + 10);
    expect_reg(RegSwitches, 0);
    expect_reg(RegRefused, 1);
    expect_reg(RegFailovers0, 1);
  endtask

  // failure with d = m + 1 meets the state after the switch
  task automatic failure_after_switch();
    int m;
    int d;
    enable_failover(1);
    command(OpStandby, 1, m);
    settle();
    d = cyc + 3;
    fail_at(0, FailReset, d);
    command(OpSwitch, 1, m);
    check(m + 1 == d, $sformatf("switch effect %0d, failure %0d", m, d));
    settle();
    expect_fo(m + 1, fo_value(1, 1, 0, 2'b01, 2'b00));
    expect_fo(d + 1, fo_value(1, 1, 0, 2'b00, 2'b01));
    expect_event(m + 2, EvHostSwitch, pair_data(0, 1));
    expect_event(d + 2, EvSessionDown, down_data(0, FailReset, Standby));
    expect_no_event(d + 3, d + 10);
    expect_reg(RegFailovers0, 0);
    expect_reg(RegStatus, status_word(Down, Active, 1, 0, FailReset, 0, 1));
  endtask

  // a switch with m = d + 1 meets the state after the failover
  task automatic switch_after_failover();
    int m;
    int d;
    enable_failover(1);
    command(OpStandby, 1, m);
    settle();
    d = cyc + 1;
    fail_at(0, FailGap, d);
    command(OpSwitch, 1, m);
    check(m == d + 1, $sformatf("switch effect %0d, failure %0d", m, d));
    settle();
    expect_fo(d + 1, fo_value(1, 1, 0, 2'b00, 2'b01));
    expect_event(d + 2, EvSessionDown, down_data(0, FailGap, Active));
    expect_event(d + 3, EvFailover, pair_data(0, 1));
    expect_event(d + 4, EvSwitchRefused, refused_data(OpSwitch, 1, Active, ReasonNotStandby));
    expect_reg(RegRefused, 1);
  endtask

  // a failure input of a down session is not taken but still refuses a command of its cycle
  task automatic same_cycle_standby();
    int m;
    int d;
    enable_failover(1);
    d = cyc + 2;
    fail_at(1, FailReset, d);
    command(OpStandby, 1, m);
    check(m == d, $sformatf("standby effect %0d, failure %0d", m, d));
    settle();
    expect_fo(d, fo_value(1, 0, 0, 2'b00, 2'b10));
    expect_fo(d + 1, fo_value(1, 0, 0, 2'b00, 2'b10));
    expect_event(d + 2, EvSwitchRefused, refused_data(OpStandby, 1, Down, ReasonFailure));
    expect_no_event(d + 3, d + 10);
    expect_reg(RegDown1, 0);
    expect_reg(RegStatus, status_word(Active, Down, 0, 0, 0, 0, 1));
  endtask

  task automatic same_cycle_halt_clear();
    int m;
    int d;
    enable_failover(1);
    d = cyc + 2;
    fail_at(0, FailGap, d);
    settle();
    command(OpStandby, 1, m);
    settle();
    command(OpSwitch, 1, m);
    settle();
    // session 1 fails with no standby in the cycle of the clear
    d = cyc + 2;
    fail_at(1, FailTimeout, d);
    command(OpHaltClear, 0, m);
    check(m == d, $sformatf("clear effect %0d, failure %0d", m, d));
    settle();
    expect_fo(d + 1, fo_value(1, 1, 1, 2'b00, 2'b11));
    expect_event(d + 2, EvSessionDown, down_data(1, FailTimeout, Active));
    expect_event(d + 3, EvNoStandby, 48'({2'(Down), 7'd0, 1'b1}));
    expect_event(d + 4, EvSwitchRefused, refused_data(OpHaltClear, 0, Down, ReasonFailure));
    expect_reg(RegStatus, status_word(Down, Down, 1, 1, FailGap, FailTimeout, 1));
  endtask

  // failover must be enabled in the down cycle itself
  task automatic enable_edge();
    int ack_cycle;
    int m;
    command(OpStandby, 1, m);
    settle();
    fail_at(0, FailReset, cyc + 1);
    reg_write(RegControl, 1, ack_cycle);
    settle();
    expect_fo(ack_cycle, fo_value(0, 0, 0, 2'b00, 2'b00));
    expect_fo(ack_cycle + 1, fo_value(1, 0, 0, 2'b00, 2'b00));
    expect_reg(RegStatus, status_word(Active, Standby, 0, 0, 0, 0, 1));
    expect_no_event(ack_cycle - 2, ack_cycle + 6);
    enable_failover(0);
    settle();
    fail_at(0, FailReset, cyc + 2);
    reg_write(RegControl, 1, ack_cycle);
    settle();
    expect_fo(ack_cycle + 1, fo_value(1, 0, 0, 2'b01, 2'b00));
    expect_fo(ack_cycle + 2, fo_value(1, 1, 0, 2'b00, 2'b01));
    expect_event(ack_cycle + 3, EvSessionDown, down_data(0, FailReset, Active));
    expect_event(ack_cycle + 4, EvFailover, pair_data(0, 1));
  endtask

  task automatic down_failure_ignored();
    int d;
    enable_failover(1);
    d = cyc + 2;
    fail_at(1, FailLink, d);
    settle();
    expect_fo(d, fo_value(1, 0, 0, 2'b00, 2'b10));
    expect_no_event(d, d + 10);
    expect_reg(RegDown1, 0);
    expect_reg(RegStatus, status_word(Active, Down, 0, 0, 0, 0, 1));
  endtask

  // with failover disabled the states stay but fail, down and halt read 0
  task automatic disable_masks();
    int d;
    int ack_cycle;
    enable_failover(1);
    d = cyc + 2;
    fail_at(0, FailClose, d);
    settle();
    expect_fo(d + 1, fo_value(1, 0, 1, 2'b00, 2'b11));
    reg_write(RegControl, 0, ack_cycle);
    settle();
    expect_fo(ack_cycle, fo_value(1, 0, 1, 2'b00, 2'b11));
    expect_fo(ack_cycle + 1, fo_value(0, 0, 0, 2'b00, 2'b00));
    expect_reg(RegStatus, status_word(Down, Down, 0, 1, FailClose, 0, 1));
    reg_write(RegControl, 1, ack_cycle);
    settle();
    expect_fo(ack_cycle + 1, fo_value(1, 0, 1, 2'b00, 2'b11));
  endtask

  // reset in the middle of a failover, then an access in the first cycle after it
  task automatic reset_mid_failover();
    int d;
    int m;
    int released;
    logic [31:0] value;
    bit err;
    int ack_cycle;
    enable_failover(1);
    command(OpStandby, 1, m);
    settle();
    d = cyc + 2;
    fail_at(0, FailGap, d);
    next_cycle(3);
    rst_ni = 1'b0;
    next_cycle(2);
    rst_ni = 1'b1;
    released = cyc;
    reg_access(0, RegStatus, 0, 0, value, err, ack_cycle);
    check(!err && value == status_word(Active, Down, 0, 0, 0, 0, 1),
          $sformatf("STATUS after reset %08x err %b", value, err));
    settle();
    for (int x = d + 3; x <= released + 1; x++) begin
      if (in_reset_seen.exists(x) && in_reset_seen[x]) expect_fo(x, '0);
      check(events_seen[x].valid !== 1'b1 || !in_reset_seen[x], "event in reset");
    end
    expect_fo(released, '0);
    expect_no_event(released, released + 10);
    expect_reg(RegControl, 0);
    expect_reg(RegDown0, 0);
    expect_reg(RegFailovers0, 0);
  endtask
