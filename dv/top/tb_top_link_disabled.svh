localparam int DisabledLink = 4;
localparam int ErroredLink = 11;
localparam int DisabledCrossings = 2000;

// a disabled link at loss of signal, then one errored crossing of an enabled link
task automatic test_link_disabled();
  logic [31:0] v;
  bring_up();
  wait_x(sm_active(ActDepth) + 16);

  // link off and without signal, then counters and alarms cleared
  wr(RegLinkEnable, 32'hFFFF & ~(32'h1 << DisabledLink));
  wait_x(8);
  link_los[DisabledLink] = 1 << 30;
  wait_x(64);
  wr(RegCommand, 32'(1 << CmdBitClearCounters));
  wr(RegAlarm, AlarmAll, 1'b0);
  tready_low_pct = 10;
  accept_ppm = 20000;
  wait_x(DisabledCrossings);

  rd_counter(CounterBaseMonitor + MonRxError, v);
  check(v[15:0] == 0, $sformatf(
        "%0d crossings of event 30 with link %0d disabled at loss of signal", v[15:0], DisabledLink
        ));
  rd(RegAlarm, v);
  check(!v[AlarmLinkError], $sformatf(
        "ALARM %05x, bit 4 clear with link %0d disabled", v[17:0], DisabledLink));

  // one crossing with both order markers wrong on an enabled link
  link_marker_fault[ErroredLink] = 1;
  wait_x(64);
  rd_counter(CounterBaseMonitor + MonRxError, v);
  check(v[15:0] == 1, $sformatf(
        "%0d crossings of event 30 after one errored crossing of link %0d", v[15:0], ErroredLink));
  rd(RegAlarm, v);
  check(v[AlarmLinkError], $sformatf("ALARM %05x, bit 4 set by link %0d", v[17:0], ErroredLink));
  accept_ppm = 0;
endtask
