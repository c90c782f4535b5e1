localparam int RestartsReadyLowPct = 30;

// Resyncs and event-counter resets back to back while both outputs carry fragments; the two streams
// merged by the restart count and the event counter give the accept sequence
task automatic test_share_restarts();
  longint t, b, c, d, e;
  int equal_heads;
  longint accepts0, merge0, wrong0, flags0;

  bring_up();
  share_watch = 1;
  share_clear();
  wr(RegOutputEnable, 32'h3);
  wait_x(sm_active(ActDepth) + 16);
  set_tready(0, RestartsReadyLowPct, 1'b0);
  set_tready(1, RestartsReadyLowPct, 1'b0);
  accepts0 = smd_stat(StatAccepts);
  merge0 = smd_stat(StatMergeRule);
  wrong0 = smd_stat(StatMergeWrong);
  flags0 = smd_stat(StatRestartFlags);
  check(share_sched.size() == 0, "no accept scheduled before the test");

  // low load: alternating fragments around a Resync and an event-counter reset
  t = w_now + 20;
  for (int i = 0; i < 6; i++) share_at(t + 40 * i, 1, CmdIdleCode);
  share_at(t + 240, 1, CmdResyncCode);
  share_at(t + 280, 0, CmdEcrCode);
  share_at(t + 281, 1, CmdIdleCode);
  share_at(t + 320, 1, CmdIdleCode);

  // accepts in consecutive crossings with restarts back to back, three per burst
  b = t + 400;
  for (int i = 0; i < 12; i++) share_at(b + i, 1, CmdIdleCode);
  share_at(b + 3, 1, CmdResyncCode);
  share_at(b + 4, 1, CmdEcrCode);
  share_at(b + 5, 1, CmdResyncCode);
  share_at(b + 150, 1, CmdIdleCode);
  share_at(b + 190, 1, CmdIdleCode);
  for (int i = 0; i < 8; i++) share_at(b + 250 + i, 1, CmdIdleCode);
  share_at(b + 252, 1, CmdEcrCode);
  share_at(b + 253, 1, CmdEcrCode);
  share_at(b + 256, 0, CmdResyncCode);
  share_at(b + 350, 1, CmdIdleCode);
  share_at(b + 390, 1, CmdIdleCode);
  for (int i = 0; i < 6; i++) share_at(b + 450 + i, 1, CmdIdleCode);
  share_at(b + 451, 1, CmdResyncCode);
  share_at(b + 452, 1, CmdResyncCode);
  share_at(b + 550, 1, CmdIdleCode);
  share_at(b + 590, 1, CmdIdleCode);
  wait_until(b + 650);

  // both outputs stopped: three restarts while the first fragments wait at both heads
  c = w_now + 20;
  set_tready(0, 0, 1'b1);
  set_tready(1, 0, 1'b1);
  share_at(c, 1, CmdIdleCode);
  share_at(c + 20, 1, CmdIdleCode);
  share_at(c + 40, 1, CmdIdleCode);
  share_at(c + 60, 1, CmdResyncCode);
  share_at(c + 80, 1, CmdIdleCode);
  share_at(c + 100, 1, CmdEcrCode);
  share_at(c + 120, 1, CmdIdleCode);
  share_at(c + 140, 0, CmdEcrCode);
  share_at(c + 160, 1, CmdIdleCode);
  share_at(c + 161, 1, CmdIdleCode);
  wait_until(c + 300);
  $display("[tb] both outputs stopped: %0d fragments received, %0d and %0d words in progress",
           share_count(0) + share_count(1), share_words_now[0], share_words_now[1]);
  set_tready(0, RestartsReadyLowPct, 1'b0);
  set_tready(1, RestartsReadyLowPct, 1'b0);
  wait_x(300);

  // one output stopped while the other carries two restarts, then the other way round
  for (int stopped = 0; stopped < ShareOutputs; stopped++) begin
    d = w_now + 20;
    set_tready(stopped, 0, 1'b1);
    for (int i = 0; i < 8; i++) share_at(d + 15 * i, 1, CmdIdleCode);
    share_at(d + 30, 1, CmdResyncCode);
    share_at(d + 75, 1, CmdEcrCode);
    wait_until(d + 200);
    set_tready(stopped, RestartsReadyLowPct, 1'b0);
    wait_x(200);
  end

  // a Resync and an event-counter reset with an accept in the same crossing, at full rate
  e = w_now + 20;
  for (int i = 0; i < 16; i++) share_at(e + i, 1, i == 7 ? CmdResyncCode : (i == 8 ? CmdEcrCode :
                                                                            CmdIdleCode));
  wait_until(e + 40);

  set_tready(0, 0, 1'b0);
  set_tready(1, 0, 1'b0);
  share_settle(400);
  check(smd_stat(StatAccepts) - accepts0 == share_sched_accepts(), $sformatf(
        "model took %0d accepts, %0d scheduled", smd_stat(StatAccepts) - accepts0,
        share_sched_accepts()));
  share_check_schedule("restarts", equal_heads);
  check(equal_heads > 0, "both heads carried the same event counter in at least one merge step");
  share_check_port_order(0, "restarts");
  share_check_port_order(1, "restarts");
  $display("[tb] model: %0d merge decisions between two heads, %0d against accept order, %0d restart fields checked",
           smd_stat(StatMergeRule) - merge0, smd_stat(StatMergeWrong) - wrong0,
           smd_stat(StatRestartFlags) - flags0);
  check(smd_stat(StatMergeRule) > merge0 && smd_stat(StatMergeWrong) == wrong0,
        "the model's merge of the two streams follows accept order");
  check(share_count(0) > 10 && share_count(1) > 10, $sformatf(
        "both outputs carried fragments (%0d and %0d)", share_count(0), share_count(1)));
endtask
