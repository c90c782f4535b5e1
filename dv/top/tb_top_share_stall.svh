localparam int StallValidPct = 10;
localparam int StallAcceptPpm = 25000;
localparam int StallPauses = 2;
localparam int StallPauseCrossings = 4000;
localparam int StallResumeCrossings = 3000;
localparam int StallThrottleLow = 32;

// output 1 stopped for good while output 0 pauses and resumes, then output 1 disabled and flushed
task automatic test_share_stall();
  logic [31:0] v, held_status, in_use;
  logic [31:0] sent[ShareOutputs], dropped[ShareOutputs];
  logic [31:0] accepts, cycles_last;
  int lost_seen, run_ends, held, saturated_reads;
  longint resume_w, released_w;

  // small fragments, so that the credit bound binds before the FIFO room
  for (int n = 0; n < NumLinks; n++) link_valid_pct[n] = StallValidPct;
  bring_up();
  share_watch = 1;
  share_clear();
  wr(RegOutputEnable, 32'h3);
  wait_x(sm_active(ActDepth) + 16);

  set_tready(1, 0, 1'b1);
  set_tready(0, 10, 1'b0);
  accept_ppm = StallAcceptPpm;
  wait_x(1000);

  saturated_reads = 0;
  for (int pause = 0; pause < StallPauses; pause++) begin
    int lost_before;
    lost_before = 0;
    foreach (share_seen[0][i]) if (share_lost_of(share_seen[0][i])) lost_before++;

    // output 0 paused: both outputs fill to their bounds, then the credits run out
    $display("[tb] output 0 paused at crossing %0d", w_now);
    set_tready(0, 0, 1'b1);
    wait_x(StallPauseCrossings / 2);
    share_status(1, v);
    check(v[ShareStatusCreditsLo+:OutCreditsW] <= OutCreditsMax, $sformatf(
          "output 1 holds %0d credits, at most %0d", v[ShareStatusCreditsLo+:OutCreditsW],
          OutCreditsMax));
    check(!v[ShareStatusRunBit], "output 1 holds no run entry");
    check(v[ShareStatusWordsW-1:0] <= ShareHeldWordsMax + FragmentMax, $sformatf(
          "output 1 holds %0d words", v[ShareStatusWordsW-1:0]));
    if (v[ShareStatusCreditsLo+:OutCreditsW] == OutCreditsMax ||
        v[ShareStatusWordsW-1:0] > ShareHeldWordsMax)
      saturated_reads++;
    share_status(0, v);
    check(v[ShareStatusCreditsLo+:OutCreditsW] <= OutCreditsMax, $sformatf(
          "output 0 holds %0d credits while paused, at most %0d",
          v[ShareStatusCreditsLo+:OutCreditsW], OutCreditsMax));
    rd(RegReadoutStatus, in_use);
    $display("[tb] paused: READOUT_STATUS %08x, %0d entries in use, throttle_o %0d", in_use,
             in_use[ShareReadoutInUseW-1:0], throttle);
    check(throttle, "throttle_o set while output 0 is paused");
    wait_x(StallPauseCrossings / 2);

    // output 0 resumes: the runs end on freed credits and the throttle falls
    resume_w = w_now;
    $display("[tb] output 0 resumes at crossing %0d", w_now);
    set_tready(0, 10, 1'b0);
    released_w = -1;
    while (w_now - resume_w < StallResumeCrossings) begin
      wait_x(4);
      if (released_w < 0 && !throttle) released_w = w_now;
    end
    check(released_w >= 0, "throttle_o released after output 0 resumed");
    $display("[tb] throttle_o released %0d crossings after the resume", released_w - resume_w);
    check(!throttle, "throttle_o low with output 0 running and output 1 stopped");
    rd(RegReadoutStatus, in_use);
    $display("[tb] resumed: READOUT_STATUS %08x, %0d entries in use", in_use,
             in_use[ShareReadoutInUseW-1:0]);
    check(in_use[ShareReadoutInUseW-1:0] < StallThrottleLow && !in_use[ShareReadoutThrottleBit],
          $sformatf(
          "%0d entries in use and throttle bit %0d after the resume",
          in_use[ShareReadoutInUseW-1:0], in_use[ShareReadoutThrottleBit]));
    share_status(1, v);
    check(v[ShareStatusCreditsLo+:OutCreditsW] <= OutCreditsMax && !v[ShareStatusRunBit],
          $sformatf("output 1 holds %0d credits and run bit %0d after the resume",
                    v[ShareStatusCreditsLo+:OutCreditsW], v[ShareStatusRunBit]));

    // a run ends where a window fragment follows lost ones with the next event counter
    lost_seen = 0;
    run_ends = 0;
    foreach (share_seen[0][i]) begin
      if (share_lost_of(share_seen[0][i])) lost_seen++;
      if (i > 0 && share_lost_of(share_seen[0][i-1]) && !share_lost_of(share_seen[0][i]) &&
          share_evt_of(share_seen[0][i]) == share_evt_of(share_seen[0][i-1]) + 1)
        run_ends++;
    end
    $display("[tb] pause %0d: %0d lost-event fragments so far, %0d runs ended by a credit", pause,
             lost_seen - lost_before, run_ends);
    check(lost_seen > lost_before, $sformatf("events lost during pause %0d", pause));
    check(run_ends > pause, $sformatf("%0d runs ended by a freed credit after pause %0d", run_ends,
                                      pause));
  end
  check(saturated_reads == StallPauses, $sformatf(
        "output 1 at its credit or room bound in %0d of %0d reads", saturated_reads, StallPauses));
  check(share_count(1) == 0, $sformatf("%0d fragments left on the stopped output 1", share_count(1)
        ));
  share_check_port_order(0, "stall");

  // output 1 disabled, output 0 drained, then output 1 flushed
  accept_ppm = 0;
  wr(RegOutputEnable, 32'h1);
  share_settle(400);
  share_status(1, held_status);
  check(!held_status[ShareStatusEnableBit] && !held_status[ShareStatusWritingBit] &&
        !held_status[ShareStatusRunBit], $sformatf("OUTPUT_STATUS 1 %08x after the disable",
                                                   held_status));
  rd(RegReadoutStatus, in_use);
  rd_counter(CounterBaseMonitor + MonAccept, accepts);
  held = int'(accepts[15:0]) - share_count(0) - share_count(1);
  $display("[tb] before the flush: %0d accepts, %0d fragments on output 0, %0d held by output 1",
           accepts[15:0], share_count(0), held);
  $display("[tb] before the flush: %0d entries in use, output 1 holds %0d credits",
           in_use[ShareReadoutInUseW-1:0], held_status[ShareStatusCreditsLo+:OutCreditsW]);
  check(held > 0 && held == int'(held_status[ShareStatusCreditsLo+:OutCreditsW]), $sformatf(
        "%0d fragments held by output 1, %0d credits in OUTPUT_STATUS 1", held,
        held_status[ShareStatusCreditsLo+:OutCreditsW]));
  check(in_use[ShareReadoutInUseW-1:0] == held_status[ShareStatusCreditsLo+:OutCreditsW],
        $sformatf("%0d entries in use, all of them output 1's", in_use[ShareReadoutInUseW-1:0]));
  check(tvalid1, "m1_axis_tvalid_o high with the first held word before the flush");
  check(int'(accepts[15:0]) == int'(smd_stat(StatAccepts)), $sformatf(
        "accept counter %0d, model %0d", accepts[15:0], smd_stat(StatAccepts)));

  wr(RegCommand, 32'(1 << (CmdBitFlushBase + 1)));
  wait_x(4);
  check(!tvalid1, "m1_axis_tvalid_o low after the flush");
  check(share_valid_falls[1] == 1 && share_valid_falls[0] == 0, $sformatf(
        "valids fallen without a handshake: %0d on output 0, %0d on output 1", share_valid_falls[0],
        share_valid_falls[1]));
  share_status(1, v);
  check(v == 32'h0, $sformatf("OUTPUT_STATUS 1 %08x after the flush, expected 0", v));
  rd(RegReadoutStatus, in_use);
  check(in_use[ShareReadoutInUseW-1:0] == 0, $sformatf(
        "%0d entries in use after the flush, %0d before", in_use[ShareReadoutInUseW-1:0],
        held_status[ShareStatusCreditsLo+:OutCreditsW]));
  settle_outputs();
  check(smd_output_stat(1, OutDropped) == longint'(held) && smd_output_stat(0, OutDropped) == 0,
        $sformatf("model settled %0d and %0d accepts as dropped, %0d held by output 1",
                  smd_output_stat(0, OutDropped), smd_output_stat(1, OutDropped), held));
  share_counters(sent, dropped);
  check(int'(dropped[1][15:0]) == held, $sformatf(
        "output 1 dropped %0d fragments, held %0d", dropped[1][15:0], held));
  check(dropped[0][15:0] == 0, "output 0 dropped nothing");
  check(int'(sent[0][15:0]) == share_count(0) && int'(sent[1][15:0]) == share_count(1), $sformatf(
        "sent counters %0d %0d, fragments seen %0d %0d", sent[0][15:0], sent[1][15:0],
        share_count(0), share_count(1)));
  check(int'(sent[0][15:0]) + int'(sent[1][15:0]) + int'(dropped[1][15:0]) == int'(accepts[15:0]),
        $sformatf("%0d + %0d sent and %0d dropped for %0d accepts", sent[0][15:0], sent[1][15:0],
                  dropped[1][15:0], accepts[15:0]));
  rd_counter(CounterBaseMonitor + MonFragment, cycles_last);
  check(int'(cycles_last[15:0]) == share_count(0), $sformatf(
        "%0d cycles with a last word accepted, %0d fragments sent", cycles_last[15:0],
        share_count(0)));

  // both outputs again, every fragment exact
  share_clear();
  wr(RegOutputEnable, 32'h3);
  set_tready(1, 10, 1'b0);
  accept_ppm = StallAcceptPpm;
  wait_x(2000);
  accept_ppm = 0;
  share_settle(400);
  check(share_count(1) > 0, $sformatf("%0d fragments on output 1 after the flush", share_count(1)));
  share_check_port_order(0, "after the flush");
  share_check_port_order(1, "after the flush");
endtask
