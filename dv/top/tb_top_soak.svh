// randomized soak

localparam int SoakErrorLinks = 3;
localparam int SoakErrorPpm = 1000;
localparam int SoakRoundsDefault = 3;
localparam int SoakCyclesPerRound = 200_000;
localparam int CounterMax = 65535;

int unsigned soak_rng;
int soak_error_link[SoakErrorLinks];
int soak_los_link;
int soak_slip_link;
int soak_off_link;
int soak_pattern_a;
int soak_pattern_b;
int soak_los_episodes;
int soak_slip_episodes;
int soak_slip_net;
int soak_resyncs;
int soak_ecrs;
int soak_bursts;
longint soak_disturbed;
longint soak_throttle_rises = 0;
bit soak_throttle_last = 0;

always @(negedge clk_core) begin
  if (throttle && !soak_throttle_last) soak_throttle_rises++;
  soak_throttle_last = throttle;
end

function automatic int soak_pick(input int span);
  return int'(xorshift(soak_rng) % span);
endfunction

// accepts are kept together with a command already scheduled in the same crossing
function automatic void soak_accept_at(input longint w);
  if (sched_cmd.exists(w)) sched_cmd[w] |= 64'h8;
  else at(w, 1, CmdIdleCode);
endfunction

// windows over the rows delivered from first to last, one accept every second crossing
function automatic void soak_windows_over(input longint first, input longint last);
  longint lead;
  lead = longint'(sm_active(ActDepth) - MatchOffsetK);
  for (longint t = first + lead; t <= last + lead; t += 2) soak_accept_at(t);
endfunction

// The enabled link comes back in the row of S + orbit + 1, S being the crossing the LINK_ENABLE set
// takes effect in, or two after a later Resync that restarts its search. Every row around it gets
// a window.
longint soak_off_search = -1;

function automatic void soak_search_start(input longint s);
  longint lead, row;
  soak_off_search = s;
  lead = longint'(sm_active(ActDepth) - MatchOffsetK);
  row = s + longint'(sm_active(ActOrbit)) + 1;
  for (longint t = row - 2 + lead; t <= row + 2 + lead; t++) soak_accept_at(t);
  $display("[tb] soak: link %0d searching from crossing %0d, expected back in row %0d",
           soak_off_link, s, row);
endfunction

function automatic void soak_resync_at(input longint r, input int l1a);
  at(r, l1a, CmdResyncCode);
  soak_resyncs++;
  soak_disturbed = r;
  if (soak_off_search >= 0 && r <= soak_off_search + longint'(sm_active(ActOrbit)))
    soak_search_start(r + 2);
endfunction

// eight roles on distinct links, drawn from the seed
task automatic soak_roles();
  int order[NumLinks];
  for (int n = 0; n < NumLinks; n++) order[n] = n;
  for (int i = NumLinks - 1; i > 0; i--) begin
    int j, swap;
    j = soak_pick(i + 1);
    swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  for (int i = 0; i < SoakErrorLinks; i++) soak_error_link[i] = order[i];
  soak_los_link  = order[3];
  soak_slip_link = order[4];
  soak_off_link  = order[5];
  soak_pattern_a = order[6];
  soak_pattern_b = order[7];
  $display(
      "[tb] soak: word errors on links %0d %0d %0d, lock loss on %0d, slip on %0d, enable on %0d, pattern on %0d and %0d",
      soak_error_link[0], soak_error_link[1], soak_error_link[2], soak_los_link, soak_slip_link,
      soak_off_link, soak_pattern_a, soak_pattern_b);
endtask

// lock loss of 20 to 59 crossings with windows over its rows and the rows after it
task automatic soak_lock_loss();
  int crossings;
  longint w;
  if (sm_link_state(soak_los_link) != LsAligned) begin
    $display("[tb] soak: link %0d not aligned, lock loss left out", soak_los_link);
    return;
  end
  crossings = 20 + soak_pick(40);
  w = w_now + 2;
  link_los[soak_los_link] = crossings;
  soak_windows_over(w, w + crossings + 20);
  soak_los_episodes++;
  soak_disturbed = w_now + crossings + 4;
  $display("[tb] soak: link %0d without signal for %0d crossings from crossing %0d", soak_los_link,
           crossings, w_now);
  wait_x(crossings + 8);
endtask

// the sender skips a crossing, then takes one back in the next slip, so the delay stays in range
task automatic soak_slip();
  int step;
  if (sm_link_state(soak_slip_link) != LsAligned) begin
    $display("[tb] soak: link %0d not aligned, slip left out", soak_slip_link);
    return;
  end
  step = soak_slip_net == 0 ? 1 : -1;
  link_slip[soak_slip_link] = step;
  soak_slip_net += step;
  soak_slip_episodes++;
  soak_windows_over(w_now + 2, w_now + 40);
  soak_disturbed = w_now;
  $display("[tb] soak: link %0d slipped by %0d crossing in crossing %0d", soak_slip_link, step,
           w_now);
  wait_x(20);
endtask

task automatic soak_link_enable();
  reg_phase();
  wr_accepts_around(RegLinkEnable, 32'hFFFF & ~(32'h1 << soak_off_link), -1, 2);
  wait_x(100 + soak_pick(200));
  reg_phase();
  wr_accepts_around(RegLinkEnable, 32'hFFFF, -1, 2);
  soak_search_start(reg_crossing_of_write());
  soak_disturbed = w_now;
endtask

// the throttle steps count the fragments outstanding, so no accept scheduled earlier may fall into them
task automatic soak_throttle();
  longint last;
  do begin
    last = -1;
    foreach (sched_cmd[w]) if (w >= w_now && w <= w_now + 4000 && sched_cmd[w][3]) last = w;
    if (last >= 0) wait_until(last + 10);
  end while (last >= 0);
  midrun_throttle();
endtask

// consecutive accepts, from a run of eight overlapping windows to one past the credits with the
// output stalled
task automatic soak_burst();
  int lengths[7] = '{8, 12, 20, 59, 60, 61, 64};
  int length;
  bit stall;
  longint w;
  length = lengths[soak_pick(7)];
  stall = length > 20;
  w = w_now + 4;
  for (int i = 0; i < length; i++) soak_accept_at(w + i);
  soak_bursts++;
  $display("[tb] soak: %0d consecutive accepts from crossing %0d, output %0s", length, w,
           stall ? "stalled" : "running");
  if (stall) tready_stall = 1;
  wait_x(length + 20 + soak_pick(60));
  tready_stall = 0;
  wait_x(40);
endtask

// the output stalled under dense accepts until the credits run out, with an event-counter reset and
// a Resync while the events are queued
task automatic soak_stall();
  int saved;
  longint w;
  saved = accept_ppm;
  accept_ppm = 100_000;
  tready_stall = 1;
  w = w_now;
  $display("[tb] soak: output stalled from crossing %0d", w);
  wait_x(300 + soak_pick(300));
  at(w_now + 3, soak_pick(2), CmdEcrCode);
  soak_ecrs++;
  $display("[tb] soak: event-counter reset in crossing %0d with the output stalled", w_now + 3);
  wait_x(200 + soak_pick(400));
  if (soak_pick(2) == 0) begin
    $display("[tb] soak: Resync in crossing %0d with the output stalled", w_now + 3);
    soak_resync_at(w_now + 3, 1);
  end
  wait_x(100 + soak_pick(200));
  tready_stall = 0;
  accept_ppm   = saved;
  $display("[tb] soak: output released in crossing %0d, %0d fragments outstanding", w_now,
           sm_outstanding());
  wait_x(400);
endtask

task automatic soak_ecr();
  longint w;
  w = w_now + 6;
  at(w, soak_pick(2), CmdEcrCode);
  soak_accept_at(w - 1);
  soak_accept_at(w + 1);
  soak_ecrs++;
  wait_x(20);
endtask

task automatic soak_trunc();
  int limit;
  limit = soak_pick(4) == 0 ? 128 : 4 + soak_pick(37);
  reg_phase();
  wr_accepts_around(RegTruncLimit, 32'(limit), -2, 1);
  wait_x(100);
endtask

// a new window size applied by a Resync with accepts on either side of it
task automatic soak_window();
  int window, saved;
  longint r;
  window = 1 + soak_pick(8);
  saved = accept_ppm;
  accept_ppm = 0;
  wr(RegWindowSize, 32'(window));
  r = w_now + 12;
  for (int i = -4; i <= 4; i++) begin
    if (i == 0) soak_resync_at(r, soak_pick(2));
    else soak_accept_at(r + i);
  end
  $display("[tb] soak: Resync in crossing %0d applies window size %0d", r, window);
  wait_until(r + 40);
  check(sm_active(ActWindow) == window, $sformatf(
        "model: window size %0d in force after the Resync in crossing %0d, written %0d",
        sm_active(
            ActWindow
        ),
        r,
        window
        ));
  shadow_status_check("after the Resync");
  accept_ppm = saved;
endtask

// Playback test words go to words 0 and 1 of both pattern links, and every access with auto-increment
// reads the next word back. The memories start with random contents that the model does not know,
// so words 0 to 2 are written before the counters are cleared, and no read-back finds an ECC error.
task automatic soak_pattern_preload();
  int links[2];
  logic [31:0] word;
  links = '{soak_pattern_a, soak_pattern_b};
  foreach (links[l]) begin
    wr(RegPatternAddr, 32'h8000_0000 | 32'(links[l] << 8));
    for (int i = 0; i < 3; i++) begin
      word = xorshift(soak_rng);
      word[31] = 1'b1;
      word[15] = 1'b0;
      wr(RegPatternData, word);
    end
  end
endtask

// every link the model knows is aligned again, within two orbits of the last disturbance
task automatic soak_readmitted();
  longint limit;
  bit all;
  int links[3];
  limit = soak_disturbed + 2 * sm_active(ActOrbit) + 600;
  forever begin
    all = 1;
    for (int n = 0; n < NumLinks; n++) if (sm_link_state(n) != LsAligned) all = 0;
    if (all || w_now > limit) break;
    wait_x(50);
  end
  links = '{soak_los_link, soak_slip_link, soak_off_link};
  foreach (links[i])
    $display(
        "[tb] soak: link %0d shown in the frames again from row %0d",
        links[i],
        u_monitor.run_start[links[i]]
    );
  soak_off_search = -1;
  for (int n = 0; n < NumLinks; n++)
    check(sm_link_state(n) == LsAligned, $sformatf(
          "model: link %0d aligned within two orbits of crossing %0d (state %0d)",
          n,
          soak_disturbed,
          sm_link_state(
              n
          )
          ));
endtask

task automatic soak_round(input int round);
  int steps[8];
  accept_ppm = 5_000 + soak_pick(25_000);
  tready_low_pct = 5 + soak_pick(30);
  $display(
      "[tb] soak: round %0d from crossing %0d, %0d accepts per million crossings, ready low %0d%%",
      round, w_now, accept_ppm, tready_low_pct);

  // the faults that need two orbits of clean data first
  soak_lock_loss();
  wait_x(100 + soak_pick(300));
  soak_slip();
  wait_x(100 + soak_pick(300));
  if (round == 0 || soak_pick(2) == 0) soak_link_enable();

  // the rest in an order drawn from the seed
  for (int i = 0; i < 8; i++) steps[i] = i;
  for (int i = 7; i > 0; i--) begin
    int j, swap;
    j = soak_pick(i + 1);
    swap = steps[i];
    steps[i] = steps[j];
    steps[j] = swap;
  end
  foreach (steps[i]) begin
    case (steps[i])
      0: soak_burst();
      1: soak_stall();
      2: soak_ecr();
      3: soak_trunc();
      4: soak_window();
      5: if (round == 0 || soak_pick(4) == 0) soak_throttle();
      6: if (round == 0 || soak_pick(4) == 0) midrun_pattern(soak_pattern_a, soak_pattern_b);
      default: soak_burst();
    endcase
    accept_ppm = 5_000 + soak_pick(25_000);
    wait_x(50 + soak_pick(400));
  end
  soak_readmitted();
endtask

// a monitor counter against its expected count, which saturates at the counter's top
task automatic soak_counter(input int index, input longint expected, input string what);
  logic [31:0] v;
  longint want;
  want = expected > CounterMax ? CounterMax : expected;
  rd_counter(index, v);
  check(longint'(v[15:0]) == want, $sformatf(
        "counter %0d (%0s) %0d, expected %0d", index, what, v[15:0], want));
endtask

task automatic test_soak();
  int unsigned seed;
  int rounds;
  longint accepts0, lost0, trunc0, frag0, oos0, thr0, oor0, rises0, errors0[SoakErrorLinks];
  logic [31:0] v, alarm, expected_alarm, delay0;
  longint thr_model, thr_tolerance;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("soak_rounds=%d", rounds)) rounds = SoakRoundsDefault;
  soak_rng = seed * 32'h6C8E_9CF5 + 32'h3C6E_F372;
  void'(xorshift(soak_rng));
  reg_rng = soak_rng ^ 32'hA54F_F53A;
  // the watchdog gets a budget per round, so a long run still ends on a hang
  if (watchdog_limit < 400_000 + longint'(rounds) * SoakCyclesPerRound)
    watchdog_limit = 400_000 + longint'(rounds) * SoakCyclesPerRound;
  soak_roles();
  $display("[tb] soak: %0d rounds", rounds);
  bring_up();
  wait_x(sm_active(ActDepth) + 16);
  rd(RegLinkStatusBase + 8'(soak_slip_link), delay0);

  soak_pattern_preload();

  // counters and alarms from a quiet point on
  wr(RegCommand, 32'(1 << CmdBitClearCounters));
  wr(RegAlarm, AlarmAll, 1'b0);
  wait_x(4);
  accepts0 = smd_stat(StatAccepts);
  lost0 = smd_stat(StatLost);
  trunc0 = smd_stat(StatTruncated);
  frag0 = smd_stat(StatFragments);
  oos0 = smd_stat(StatOutOfSync);
  thr0 = smd_stat(StatThrottleCrossings);
  oor0 = smd_stat(StatOutOfRange);
  rises0 = soak_throttle_rises;
  foreach (soak_error_link[i]) begin
    errors0[i] = link_errors_injected[soak_error_link[i]];
    link_err_ppm[soak_error_link[i]] = SoakErrorPpm;
  end
  soak_disturbed = w_now;

  for (int round = 0; round < rounds; round++) soak_round(round);

  // quiet end: every accept answered, the queue empty and throttle_o low
  accept_ppm   = 0;
  tready_stall = 0;
  foreach (soak_error_link[i]) link_err_ppm[soak_error_link[i]] = 0;
  drain();
  wait_x(100);
  check(sm_outstanding() == 0, $sformatf("%0d fragments outstanding at the end", sm_outstanding()));
  check(throttle == 1'b0, "throttle_o low once the readout drained");
  rd(RegReadoutStatus, v);
  check(v[6:0] == 7'd0 && !v[8], $sformatf("READOUT_STATUS %08x once the readout drained", v));
  rd(RegLinkMasked, v);
  check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x at the end", v[15:0]));
  rd(RegEventCounter, v);
  check(v[23:0] == 24'(sm_event_counter()), $sformatf(
        "EVENT_COUNTER %0d, model %0d", v[23:0], sm_event_counter()));
  rd(RegLinkStatusBase + 8'(soak_slip_link), v);
  check(int'(v[6:0]) == int'(delay0[6:0]) + soak_slip_net, $sformatf(
        "link %0d delay %0d after slips adding up to %0d, was %0d",
        soak_slip_link,
        v[6:0],
        soak_slip_net,
        delay0[6:0]
        ));

  // readout counters against the model
  soak_counter(CounterBaseMonitor + MonAccept, smd_stat(StatAccepts) - accepts0, "accepts");
  soak_counter(CounterBaseMonitor + MonFragment, smd_stat(StatFragments) - frag0, "fragments sent");
  soak_counter(CounterBaseMonitor + MonLost, smd_stat(StatLost) - lost0, "lost events");
  soak_counter(CounterBaseMonitor + MonTruncated, smd_stat(StatTruncated) - trunc0,
               "truncated fragments");
  soak_counter(CounterBaseMonitor + MonOutOfSync, smd_stat(StatOutOfSync) - oos0,
               "out-of-sync declarations");

  // the model samples throttle_o once per crossing in the strobe cycle, so each rise and fall may
  // count one crossing either way
  thr_model = smd_stat(StatThrottleCrossings) - thr0;
  thr_tolerance = 2 * (soak_throttle_rises - rises0) + 2;
  rd_counter(CounterBaseMonitor + MonThrottle, v);
  check(
      longint'(v[15:0]) >= thr_model - thr_tolerance &&
        longint'(v[15:0]) <= thr_model + thr_tolerance ||
        thr_model - thr_tolerance >= CounterMax && v[15:0] == 16'(CounterMax),
      $sformatf(
      "crossings with throttle set counted %0d, model %0d, within %0d",
      v[15:0],
      thr_model,
      thr_tolerance
      ));

  // link faults counted on their own link
  soak_counter(CounterBaseAlign + AlignCountersPerLink * soak_los_link + AlignCntOutOfSync,
               soak_los_episodes, $sformatf("link %0d out of sync", soak_los_link));
  soak_counter(CounterBaseAlign + AlignCountersPerLink * soak_los_link + AlignCntReadmit,
               soak_los_episodes, $sformatf("link %0d readmissions", soak_los_link));
  soak_counter(CounterBaseAlign + AlignCountersPerLink * soak_slip_link + AlignCntOutOfSync,
               soak_slip_episodes, $sformatf("link %0d out of sync", soak_slip_link));
  soak_counter(CounterBaseAlign + AlignCountersPerLink * soak_slip_link + AlignCntReadmit,
               soak_slip_episodes, $sformatf("link %0d readmissions", soak_slip_link));
  foreach (soak_error_link[i]) begin
    int link;
    link = soak_error_link[i];
    rd_counter(CounterBaseAlign + AlignCountersPerLink * link + AlignCntErrored, v);
    $display("[tb] soak: link %0d, %0d word errors injected, %0d errored words counted", link,
             link_errors_injected[link] - errors0[i], v[15:0]);
    check(v[15:0] > 0 && longint'(v[15:0]) <= link_errors_injected[link] - errors0[i], $sformatf(
          "link %0d errored words counted %0d, %0d injected",
          link,
          v[15:0],
          link_errors_injected[link] - errors0[i]
          ));
  end

  // alarms: those the model predicts, the ones of faults the run never makes clear, and the link
  // error bit, which every word error sets
  expected_alarm = '0;
  expected_alarm[AlarmLinkOutOfSync] = smd_stat(StatOutOfSync) > oos0;
  expected_alarm[AlarmLinkError] = 1'b1;
  expected_alarm[AlarmEventLost] = smd_stat(StatLost) > lost0;
  expected_alarm[AlarmTruncated] = smd_stat(StatTruncated) > trunc0;
  expected_alarm[AlarmThrottle] = thr_model > 0 || soak_throttle_rises > rises0;
  expected_alarm[AlarmOutOfRange] = smd_stat(StatOutOfRange) > oor0;
  rd(RegAlarm, alarm);
  check(alarm[AlarmW-1:0] == expected_alarm[AlarmW-1:0], $sformatf(
        "ALARM %05x, expected %05x", alarm[AlarmW-1:0], expected_alarm[AlarmW-1:0]));
  $display(
      "[tb] soak: %0d rounds, %0d lock losses, %0d slips, %0d Resyncs, %0d event-counter resets, %0d bursts, %0d accepts, %0d lost, %0d truncated",
      rounds, soak_los_episodes, soak_slip_episodes, soak_resyncs, soak_ecrs, soak_bursts, smd_stat(
      StatAccepts) - accepts0, smd_stat(StatLost) - lost0, smd_stat(StatTruncated) - trunc0);
endtask
