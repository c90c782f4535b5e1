// receiver FIFO overflow and underflow from a receive clock off the core frequency

localparam int SlipLinks = 2;
localparam int SlipOverflow = 0;
localparam int SlipUnderflow = 1;
// room for the sender to move by a whole FIFO either way and stay within the automatic delay range
localparam int SlipDelayMin = 10;
localparam int SlipDelayMax = 50;
// clock offsets of 2 to 4 percent, chosen by the seed
localparam int SlipPercentMin = 2;
localparam int SlipPercentSpan = 3;
// Entries gained or lost by the FIFO before the slip, measured as the growth of the pin-to-delay-line
// time of the last word that entered the delay line. The level at the read point is at most 2 at the
// core frequency. An overflow needs a level above four or a full FIFO of 8, and an underflow needs an
// empty FIFO. Each bound is widened by one entry for the synchronizer sample that may land late.
localparam real SlipOverflowGrowthMin = 2.0;
localparam real SlipOverflowGrowthMax = 9.0;
localparam real SlipUnderflowGrowthMin = -3.0;
// a new read point lies within the latency budget of the old one, widened by one core cycle for a
// read point kept over the start
localparam real SlipPinLatSpan = 1.5;

longint slip_back[NumLinks] = '{default: -1};
real slip_pin_lat[NumLinks];

// windows over the rows delivered from first to last, one accept every second crossing
function automatic void slip_windows_over(input longint first, input longint last);
  longint lead;
  lead = longint'(sm_active(ActDepth) - MatchOffsetK);
  for (longint t = first + lead; t <= last + lead; t += 2) at(t, 1, CmdIdleCode);
endfunction

// the first row in which the link is shown again after its slip, with windows over the rows around it
task automatic slip_watch(input int link, input longint slip, input longint deadline);
  slip_back[link] = -1;
  fork
    begin
      while (u_monitor.first_row_after(link, slip) < 0 && w_now < deadline) @(negedge clk_core);
      slip_back[link] = u_monitor.first_row_after(link, slip);
      if (slip_back[link] >= 0) begin
        slip_pin_lat[link] = sm_row_pin_lat(slip_back[link], link);
        slip_windows_over(slip_back[link] - 2, slip_back[link] + 2);
      end
    end
  join_none
endtask

// One link's receive clock runs fast and another's slow, each until the frames show its slip, then
// both return to the core frequency with clean data. Both links take the first slots of every frame,
// so every row tells whether they were delivered.
task automatic test_rx_overflow();
  int unsigned seed;
  int percent, orbit, wait_limit;
  int link[SlipLinks];
  longint period[SlipLinks];
  longint slip[SlipLinks];
  real growth[SlipLinks];
  string label[SlipLinks];
  logic [31:0] v, status;
  logic [31:0] d[];
  bit ok;
  longint cap, start, frames0, exact0, frags0, frag_exact0, oos0, readmit0;
  int distinct;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  percent = SlipPercentMin + int'(seed % SlipPercentSpan);
  label[SlipOverflow] = "overflow";
  label[SlipUnderflow] = "underflow";
  quality_mode = 2;
  bring_up();
  orbit = sm_active(ActOrbit);

  // two aligned links with room to move, picked from a start that depends on the seed
  link[SlipOverflow] = -1;
  link[SlipUnderflow] = -1;
  for (int i = 0; i < NumLinks; i++) begin
    int n, delay;
    n = (i + 5 * int'(seed)) % NumLinks;
    delay = int'(last_status[n][6:0]);
    if (last_status[n][9:8] != 2'd1 || delay < SlipDelayMin || delay > SlipDelayMax) continue;
    if (link[SlipOverflow] < 0) link[SlipOverflow] = n;
    else if (link[SlipUnderflow] < 0) link[SlipUnderflow] = n;
  end
  check(link[SlipUnderflow] >= 0, $sformatf(
        "two aligned links with a delay of %0d to %0d", SlipDelayMin, SlipDelayMax));
  if (link[SlipUnderflow] < 0) return;
  period[SlipOverflow] = 2 * ((CorePeriodPs * 100 / (100 + percent) + 1) / 2);
  period[SlipUnderflow] = 2 * ((CorePeriodPs * 100 / (100 - percent) + 1) / 2);
  wait_limit = int'((SlipOverflowGrowthMax + 2.0) * 100.0 / real'(percent));

  for (int i = 0; i < SlipLinks; i++) link_force_best[link[i]] = 1;
  wait_x(sm_active(ActDepth) + 16);
  wr(RegCommand, 32'((1 << CmdBitClearCounters) | (1 << CmdBitClearLatched)));
  wr(RegAlarm, 32'h3FFFF, 1'b0);
  tready_low_pct = 10;
  accept_ppm = 25000;
  wait_x(200);
  frames0 = smd_stat(StatFrames);
  exact0 = smd_stat(StatFramesExact);
  frags0 = smd_stat(StatFragments);
  frag_exact0 = smd_stat(StatFragmentsExact);
  oos0 = smd_stat(StatOutOfSync);
  readmit0 = smd_stat(StatReadmit);

  // each clock off frequency until its slip is seen, then back at the core frequency
  for (int i = 0; i < SlipLinks; i++) begin
    sm_link_may_slip(link[i], 1);
    link_period_ps[link[i]] = period[i];
    slip[i] = -1;
    $display("[tb] %s: link %0d (delay %0d) on a %0d ps receive clock from crossing %0d", label[i],
             link[i], last_status[link[i]][6:0], period[i], w_now);
  end
  start = w_now;
  while ((slip[SlipOverflow] < 0 || slip[SlipUnderflow] < 0) && w_now - start < wait_limit) begin
    wait_x(1);
    for (int i = 0; i < SlipLinks; i++)
      if (slip[i] < 0 && sm_link_slip_row(link[i]) >= 0) begin
        link_period_ps[link[i]] = 0;
        slip[i] = sm_link_slip_row(link[i]);
        growth[i] = sm_link_slip_growth(link[i]);
        slip_windows_over(slip[i] - 4, slip[i] + 4);
        slip_watch(link[i], slip[i], slip[i] + 2 * orbit + 400);
        $display(
            "[tb] %s: link %0d slipped in row %0d, %0d crossings after its clock moved, FIFO grown by %.2f entries",
            label[i], link[i], slip[i], slip[i] - start, growth[i]);
      end
  end
  for (int i = 0; i < SlipLinks; i++) begin
    link_period_ps[link[i]] = 0;
    sm_link_may_slip(link[i], 0);
    check(slip[i] >= 0, $sformatf(
          "%s: link %0d slipped within %0d crossings at %0d%% off the core frequency", label[i],
          link[i], wait_limit, percent));
  end
  if (slip[SlipOverflow] < 0 || slip[SlipUnderflow] < 0) return;
  check(growth[SlipOverflow] >= SlipOverflowGrowthMin && growth[SlipOverflow] <= SlipOverflowGrowthMax,
        $sformatf("overflow after %.2f entries gained, expected %.1f to %.1f", growth[SlipOverflow],
                  SlipOverflowGrowthMin, SlipOverflowGrowthMax));
  check(growth[SlipUnderflow] >= SlipUnderflowGrowthMin && growth[SlipUnderflow] < 0.0, $sformatf(
        "underflow after %.2f entries lost, expected %.1f to 0", growth[SlipUnderflow],
        SlipUnderflowGrowthMin));

  // masked while searching, and nothing out of range
  u_i2c.reg_read(RegLinkMasked, 2, d, ok, cap);
  check(ok, "I2C burst read of LINK_MASKED and LINK_OUT_OF_RANGE during the search");
  for (int i = 0; i < SlipLinks; i++)
    check(cap > slip[i] + 2 && cap < slip[i] + orbit - 2, $sformatf(
          "%s: LINK_MASKED captured in crossing %0d, inside the search from row %0d", label[i], cap,
          slip[i]));
  check(ok && d[0][15:0] == 16'((1 << link[SlipOverflow]) | (1 << link[SlipUnderflow])), $sformatf(
        "LINK_MASKED %04x during the search", ok ? d[0][15:0] : 16'hFFFF));
  check(ok && d[1][15:0] == 16'h0, $sformatf(
        "LINK_OUT_OF_RANGE %04x during the search", ok ? d[1][15:0] : 16'hFFFF));

  // readmission within two orbits of the slip, and not before one
  while ((slip_back[link[SlipOverflow]] < 0 || slip_back[link[SlipUnderflow]] < 0) &&
         w_now < slip[SlipOverflow] + 2 * orbit + 400 && w_now < slip[SlipUnderflow] + 2 * orbit + 400)
    wait_x(16);
  wait_x(sm_active(ActDepth) + 16);
  for (int i = 0; i < SlipLinks; i++) begin
    longint back;
    back = slip_back[link[i]];
    check(back >= 0, $sformatf("%s: link %0d shown again after its slip", label[i], link[i]));
    if (back >= 0)
      $display("[tb] %s: link %0d readmitted in row %0d, %0d crossings (%.3f orbits) after its slip",
               label[i], link[i], back, back - slip[i], real'(back - slip[i]) / real'(orbit));
    check(back < 0 || (back - slip[i] >= orbit && back - slip[i] <= 2 * orbit), $sformatf(
          "%s: readmitted %0d crossings after the slip, expected %0d to %0d", label[i],
          back - slip[i], orbit, 2 * orbit));
    check(sm_link_first_seen(link[i]) == back && sm_link_state(link[i]) == LsAligned, $sformatf(
          "%s: the model readmitted link %0d in row %0d (state %0d)", label[i], link[i],
          sm_link_first_seen(link[i]), sm_link_state(link[i])));
  end

  // status, latched bits and counters
  u_i2c.reg_read(RegLinkMasked, 2, d, ok, cap);
  check(ok && d[0][15:0] == 16'h0, $sformatf(
        "LINK_MASKED %04x after the readmissions", ok ? d[0][15:0] : 16'hFFFF));
  check(ok && d[1][15:0] == 16'h0, $sformatf(
        "LINK_OUT_OF_RANGE %04x after the readmissions", ok ? d[1][15:0] : 16'hFFFF));
  rd(RegAlarm, v);
  $display("[tb] ALARM %05x", v[17:0]);
  check(v[AlarmLinkOutOfSync] && v[AlarmLinkError], $sformatf(
        "ALARM %05x has the out-of-sync and link error bits", v[17:0]));
  check(!v[AlarmOutOfRange] && !v[AlarmAlignTimeout], $sformatf(
        "ALARM %05x has neither the out-of-range nor the timeout bit", v[17:0]));
  for (int i = 0; i < SlipLinks; i++) begin
    int n, delay, arrival;
    real lat;
    n = link[i];
    rd(RegLinkStatusBase + 8'(n), status);
    delay = int'(status[6:0]);
    arrival = int'(status[23:12]);
    lat = slip_pin_lat[n] - real'(delay);
    $display(
        "[tb] %s: link %0d LINK_STATUS %08x, delay %0d (was %0d), pin to delay line %.3f crossings (was %.3f)",
        label[i], n, status, delay, last_status[n][6:0], lat, sm_link_fifo_lat(n));
    check(status[9:8] == 2'd1, $sformatf("%s: link %0d aligned again", label[i], n));
    check(delay == (int'(last_reference[11:0]) - arrival + orbit) % orbit + sm_active(ActOffset),
          $sformatf("%s: delay %0d from the reference %0d and the arrival %0d", label[i], delay,
                    last_reference[11:0], arrival));
    check(lat >= 0.0 && lat <= 4.0 && lat - sm_link_fifo_lat(n) <= SlipPinLatSpan &&
          sm_link_fifo_lat(n) - lat <= SlipPinLatSpan, $sformatf(
          "%s: pin to delay line %.3f crossings after the restart, %.3f before", label[i], lat,
          sm_link_fifo_lat(n)));
    rd_counter(CounterBaseRx + RxCountersPerLink * n + RxCntFifoSlip, v);
    check(v[15:0] == 1, $sformatf("%s: link %0d FIFO slip count %0d, expected 1", label[i], n,
                                  v[15:0]));
    rd_counter(CounterBaseAlign + AlignCountersPerLink * n + AlignCntOutOfSync, v);
    check(v[15:0] == 1, $sformatf("%s: link %0d out-of-sync count %0d, expected 1", label[i], n,
                                  v[15:0]));
    rd_counter(CounterBaseAlign + AlignCountersPerLink * n + AlignCntReadmit, v);
    check(v[15:0] == 1, $sformatf("%s: link %0d readmission count %0d, expected 1", label[i], n,
                                  v[15:0]));
  end

  // the FIFO slip latched on the two links alone
  u_i2c.reg_read(RegLinkLatchedBase, NumLinks, d, ok, cap);
  check(ok, "I2C burst read of LINK_LATCHED");
  for (int n = 0; n < NumLinks; n++) begin
    bit slipped;
    slipped = n == link[SlipOverflow] || n == link[SlipUnderflow];
    check(ok && d[n][5:0] == (slipped ? 6'h20 : 6'h00), $sformatf(
          "link %0d LINK_LATCHED %02x, expected %02x", n, ok ? d[n][5:0] : 6'h3F,
          slipped ? 6'h20 : 6'h00));
  end

  // one errored word in the row of each slip, masked words after it
  distinct = slip[SlipOverflow] == slip[SlipUnderflow] ? 1 : 2;
  rd_counter(CounterBaseMonitor + MonOutOfSync, v);
  check(v[15:0] == 16'(distinct), $sformatf(
        "%0d crossings with an out-of-sync declaration, expected %0d", v[15:0], distinct));
  rd_counter(CounterBaseMonitor + MonLinkError, v);
  check(v[15:0] == 16'(distinct), $sformatf(
        "%0d crossings with an errored link word, expected %0d", v[15:0], distinct));

  // the model saw the two slips and readmissions and nothing else
  check(smd_stat(StatOutOfSync) - oos0 == 2, $sformatf(
        "the model saw %0d out-of-sync declarations, expected 2", smd_stat(StatOutOfSync) - oos0));
  check(smd_stat(StatReadmit) - readmit0 == 2, $sformatf(
        "the model saw %0d readmissions, expected 2", smd_stat(StatReadmit) - readmit0));
  accept_ppm = 0;
  drain();
  $display("[tb] %0d frames (%0d fully predicted), %0d fragments (%0d compared word for word)",
           smd_stat(StatFrames) - frames0, smd_stat(StatFramesExact) - exact0,
           smd_stat(StatFragments) - frags0, smd_stat(StatFragmentsExact) - frag_exact0);
  check(smd_stat(StatFragments) - frags0 > 500, "fragments of the run received");
endtask
