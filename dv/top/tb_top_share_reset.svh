localparam int ResetRxLink = 5;
localparam int ResetRxCycles = 40;
localparam int ResetAcceptPpm = 30000;
localparam int ResetReadyLowPct = 30;
localparam int ResetCoreResets = 2;
localparam int ResetAcceptsAfter = 3;
localparam int ResetFillAccepts = 2;
localparam logic [31:0] ResetStatusOutput0 = 32'h0100_0000;

// each reset alone with both outputs busy, and a register access in the first cycle after it
task automatic test_share_reset();
  logic [31:0] v;
  logic [31:0] sent[ShareOutputs], dropped[ShareOutputs];
  bit ok;
  int c0, c1;
  longint accepts0;

  bring_up();
  share_watch = 1;
  share_clear();
  wr(RegOutputEnable, 32'h3);
  wait_x(sm_active(ActDepth) + 16);
  accepts0 = smd_stat(StatAccepts);
  set_tready(0, ResetReadyLowPct, 1'b0);
  set_tready(1, ResetReadyLowPct, 1'b0);
  accept_ppm = ResetAcceptPpm;
  wait_x(1500);

  // receive reset of one link: both outputs go on
  c0 = share_count(0);
  c1 = share_count(1);
  @(negedge rx_clk[ResetRxLink]);
  rx_rst_n[ResetRxLink] = 1'b0;
  sm_link_restart(ResetRxLink, $time + ResetRxCycles * CorePeriodPs);
  $display("[tb] rx reset of link %0d at crossing %0d", ResetRxLink, w_now);
  repeat (ResetRxCycles) @(negedge rx_clk[ResetRxLink]);
  rx_rst_n[ResetRxLink] = 1'b1;
  u_i2c.read1_start_at(longint'($time) + 1000, RegOutputEnable, v, ok);
  check(ok && v == 32'h3, $sformatf("OUTPUT_ENABLE %08x read right after the rx reset (ack %0d)", v,
                                    ok));
  wait_x(1000);
  $display("[tb] around the rx reset: %0d fragments on output 0, %0d on output 1",
           share_count(0) - c0, share_count(1) - c1);
  check(share_count(0) > c0 && share_count(1) > c1, "both outputs carried fragments around the rx reset");
  share_status(1, v);
  check(v[ShareStatusEnableBit], "OUTPUT_STATUS 1 shows output 1 enabled after the rx reset");
  accept_ppm = 0;
  set_tready(0, 0, 1'b0);
  set_tready(1, 0, 1'b0);
  share_settle(400);
  share_check_consecutive("rx reset", 0, 0, int'(smd_stat(StatAccepts) - accepts0));
  share_counters(sent, dropped);
  check(int'(sent[0][15:0]) == share_count(0) && int'(sent[1][15:0]) == share_count(1) &&
        dropped[0] == 0 && dropped[1] == 0, "output counters after the rx reset");

  // core resets, each with both outputs enabled, both ports stopped and holding words
  for (int k = 0; k < ResetCoreResets; k++) begin
    share_clear();
    // the core reset before this one left output 0 alone enabled
    wr(RegOutputEnable, 32'h3);
    set_tready(0, ResetReadyLowPct, 1'b0);
    set_tready(1, ResetReadyLowPct, 1'b0);
    accept_ppm = ResetAcceptPpm;
    wait_x(600);
    set_tready(0, 0, 1'b1);
    set_tready(1, 0, 1'b1);
    // an empty output takes a fragment before one holding words, so two built now fill both ports
    for (int i = 0; i < ResetFillAccepts; i++) at(w_now + 2 + 4 * i, 1, CmdIdleCode);
    wait_x(300);
    accept_ppm = 0;
    check(tvalid && tvalid1, $sformatf(
          "both valids high before core reset %0d (%0d %0d)", k, tvalid,
          tvalid1));
    share_check_port_order(0, "before the core reset");
    share_check_port_order(1, "before the core reset");
    $display("[tb] core reset %0d at crossing %0d", k, w_now);
    share_reset_cycles_checked = 0;
    core_reset_assert();
    repeat (20) @(negedge clk_core);
    check(share_reset_cycles_checked >= 19, $sformatf(
          "%0d reset cycles checked for both valids low", share_reset_cycles_checked));
    share_clear();
    set_tready(0, 0, 1'b0);
    set_tready(1, 0, 1'b0);
    fork
      begin
        repeat (2) @(negedge clk_core);
        core_reset_release();
      end
    join_none
    // the SDA fall lands in the first ordinary cycle after the release
    u_i2c.read1_start_at(longint'($time) + 3 * CorePeriodPs + 7250,
                         k == 0 ? RegOutputEnable : RegOutputStatusBase, v, ok);
    check(ok && v == (k == 0 ? 32'h1 : ResetStatusOutput0), $sformatf(
          "%s %08x read from the first cycle after core reset %0d (ack %0d)",
          k == 0 ? "OUTPUT_ENABLE" : "OUTPUT_STATUS 0", v, k, ok));
    share_status(1, v);
    check(v == 32'h0, $sformatf("OUTPUT_STATUS 1 %08x after core reset %0d", v, k));

    // nothing held before the reset leaves, and output 0 alone takes the next fragments
    check(share_count(0) == 0 && share_count(1) == 0 && share_words_now[0] == 0 &&
          share_words_now[1] == 0, "no word left either port between the reset and the first accept");
    for (int i = 0; i < ResetAcceptsAfter; i++) at(w_now + 20 + 6 * i, 1, CmdIdleCode);
    wait_x(300);
    check(share_count(0) == ResetAcceptsAfter && share_count(1) == 0, $sformatf(
          "after core reset %0d: %0d fragments on output 0, %0d on output 1", k, share_count(0),
          share_count(1)));
    share_check_consecutive("after the core reset", 0, 0, ResetAcceptsAfter);
    share_counters(sent, dropped);
    check(int'(sent[0][15:0]) == ResetAcceptsAfter && sent[1] == 0 && dropped[0] == 0 &&
          dropped[1] == 0, $sformatf("output counters after core reset %0d", k));
  end

  // aligned again, both outputs
  align_and_handover(w_release);
  share_clear();
  wr(RegOutputEnable, 32'h3);
  accepts0 = smd_stat(StatAccepts);
  wait_x(sm_active(ActDepth) + 16);
  set_tready(0, ResetReadyLowPct, 1'b0);
  set_tready(1, ResetReadyLowPct, 1'b0);
  accept_ppm = ResetAcceptPpm;
  wait_x(2000);
  accept_ppm = 0;
  set_tready(0, 0, 1'b0);
  set_tready(1, 0, 1'b0);
  share_settle(400);
  share_check_consecutive("after the resets", ResetAcceptsAfter, 0,
                          int'(smd_stat(StatAccepts) - accepts0));
endtask
