localparam int EnableSparseAccepts = 12;
localparam int EnableSparseSpacing = 100;
localparam int EnableAcceptPpm = 25000;
localparam int EnableWaitAccepts = 24;
localparam int EnableDrainCrossings = 500;
// throttle_high 16, throttle_low 8, so that the fragments held back by the disable raise it
localparam logic [31:0] EnableThrottle = 32'h0000_0810;

// OUTPUT_ENABLE changed in mid-run: output 0 alone to both, both to output 0 alone, both off while
// fragments wait and throttle_o rises, and both on again
task automatic test_share_enable();
  logic [31:0] v, in_use;
  logic [31:0] sent[ShareOutputs], dropped[ShareOutputs];
  longint s, t, s_off, s_on, throttle0;
  int first, alternations, late, port1_frozen, accepts;

  bring_up();
  share_watch = 1;
  share_clear();
  wait_x(sm_active(ActDepth) + 16);
  set_tready(0, 0, 1'b0);
  set_tready(1, 0, 1'b0);

  // output 0 alone, as after every core reset
  rd(RegOutputEnable, v);
  check(v == 32'h1, $sformatf("OUTPUT_ENABLE %08x after the core reset", v));
  t = w_now + 20;
  for (int i = 0; i < EnableSparseAccepts; i++)
    share_at(t + EnableSparseSpacing * i, 1, CmdIdleCode);
  wait_until(t + EnableSparseSpacing * EnableSparseAccepts);
  check(share_count(0) == EnableSparseAccepts && share_count(1) == 0, $sformatf(
        "output 0 alone: %0d fragments on output 0, %0d on output 1", share_count(0),
        share_count(1)));

  // both: at low load the fragments alternate, output 1 first because output 0 took the last one
  wr(RegOutputEnable, 32'h3);
  s = u_i2c.write_sampled_w + 1;
  $display("[tb] both outputs enabled from crossing %0d", s);
  first = share_count(0) + share_count(1);
  t = w_now + 20;
  for (int i = 0; i < EnableSparseAccepts; i++)
    share_at(t + EnableSparseSpacing * i, 1, CmdIdleCode);
  wait_until(t + EnableSparseSpacing * EnableSparseAccepts);
  begin
    share_frag_t merged[$];
    int equal_heads;
    share_merge(merged, equal_heads);
    alternations = 0;
    for (int i = first; i < merged.size(); i++)
    if (merged[i].port == ((i - first) % 2 == 0 ? 1 : 0)) alternations++;
    check(merged.size() - first == EnableSparseAccepts && alternations == EnableSparseAccepts,
          $sformatf("%0d of %0d fragments after the enable on the alternating output",
                    alternations, merged.size() - first));
  end
  share_check_schedule("output 0 alone, then both", late);
  share_sched.delete();

  // throughput traffic on both, then output 0 alone again
  share_clear();
  accepts = int'(smd_stat(StatAccepts));
  set_tready(0, 10, 1'b0);
  set_tready(1, 10, 1'b0);
  accept_ppm = EnableAcceptPpm;
  wait_x(3000);
  check(share_count(0) > 10 && share_count(1) > 10, $sformatf(
        "both outputs busy: %0d and %0d fragments", share_count(0), share_count(1)));
  wr(RegOutputEnable, 32'h1);
  s = u_i2c.write_sampled_w + 1;
  $display("[tb] output 1 disabled from crossing %0d", s);
  share_status(1, v);
  check(!v[ShareStatusEnableBit], "OUTPUT_STATUS 1 shows output 1 disabled");
  wait_x(2000);
  late = share_count_after(1, s + EnableDrainCrossings);
  port1_frozen = share_count(1);
  check(late == 0, $sformatf(
        "%0d fragments completed on output 1 more than %0d crossings after its disable", late,
        EnableDrainCrossings));
  share_status(1, v);
  check(v[ShareStatusWordsW-1:0] == 0 && v[ShareStatusCreditsLo+:OutCreditsW] == 0, $sformatf(
        "disabled output 1 has sent everything it held (OUTPUT_STATUS 1 %08x)", v));

  // both off: fragments wait, the entries in use rise past the high mark, nothing leaves
  wr(RegThrottle, EnableThrottle);
  accept_ppm = 0;
  throttle0 = share_throttle_cycles;
  wr(RegOutputEnable, 32'h0);
  s_off = u_i2c.write_sampled_w + 1;
  $display("[tb] both outputs disabled from crossing %0d", s_off);
  for (int i = 0; i < EnableWaitAccepts; i++) at(w_now + 20 + 40 * i, 1, CmdIdleCode);
  share_status(0, v);
  check(v[ShareStatusWordsW-1:0] == 0 && !v[ShareStatusWritingBit] && !v[ShareStatusEnableBit],
        $sformatf("OUTPUT_STATUS 0 %08x while both are disabled", v));
  rd(RegReadoutStatus, in_use);
  $display("[tb] both disabled: READOUT_STATUS %08x, %0d entries in use", in_use,
           in_use[ShareReadoutInUseW-1:0]);
  check(in_use[ShareReadoutInUseW-1:0] >= EnableWaitAccepts && in_use[ShareReadoutThrottleBit],
        $sformatf("%0d entries in use and throttle bit %0d while both are disabled",
                  in_use[ShareReadoutInUseW-1:0], in_use[ShareReadoutThrottleBit]));
  wr(RegOutputEnable, 32'h3);
  s_on = u_i2c.write_sampled_w + 1;
  $display("[tb] both outputs enabled again from crossing %0d, %0d crossings after the disable",
           s_on, s_on - s_off);
  late = 0;
  for (int p = 0; p < ShareOutputs; p++)
  foreach (share_seen[p][i])
  if (share_seen[p][i].w_last > s_off + EnableDrainCrossings && share_seen[p][i].w_last < s_on)
    late++;
  check(late == 0, $sformatf("%0d fragments completed while both outputs were disabled", late));
  check(share_throttle_cycles > throttle0, $sformatf(
        "throttle_o set in %0d cycles while both outputs were disabled",
        share_throttle_cycles - throttle0));

  // both on again: the waiting fragments leave on both outputs and the throttle falls
  accept_ppm = EnableAcceptPpm;
  wait_x(2000);
  accept_ppm = 0;
  set_tready(0, 0, 1'b0);
  set_tready(1, 0, 1'b0);
  share_settle(400);
  check(!throttle, "throttle_o low once the waiting fragments have left");
  check(share_count(1) > port1_frozen, $sformatf(
        "output 1 carries fragments again (%0d after %0d)", share_count(1), port1_frozen));
  accepts = int'(smd_stat(StatAccepts)) - accepts;
  share_check_consecutive("enable changes", EnableSparseAccepts * 2, 0, accepts);
  share_check_port_order(0, "enable changes");
  share_check_port_order(1, "enable changes");
  share_counters(sent, dropped);
  rd_counter(CounterBaseMonitor + MonAccept, v);
  check(int'(v[15:0]) == 2 * EnableSparseAccepts + accepts, $sformatf(
        "accept counter %0d, model %0d", v[15:0], 2 * EnableSparseAccepts + accepts));
  check(dropped[0] == 0 && dropped[1] == 0, "no fragment dropped");
  check(int'(sent[0][15:0]) + int'(sent[1][15:0]) == 2 * EnableSparseAccepts + accepts, $sformatf(
        "%0d fragments sent for %0d accepts", sent[0][15:0] + sent[1][15:0],
        2 * EnableSparseAccepts + accepts));
  check(smd_stat(StatLost) == 0, $sformatf("%0d events lost", smd_stat(StatLost)));
endtask
