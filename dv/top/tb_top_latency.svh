// trigger latency against the rx clock phase, the guard and late returns of the latest link

localparam int ShortOrbit = 128;
localparam int SweepSteps = 4;
localparam int SweepJitterPs = 20;
localparam int NearEdgePs = 50;
localparam int NearEdgeJitterPs = 25;
localparam int NearEdgeCrossings = 100_000;
localparam int LatestLink = 2;
// the other links start within 40 crossings, so this link alone sets the reference
localparam int LatestOffset = 45;
localparam real LatencyLimit = 4.0;

// phase of every link as set by the test, -1 where the seed chose it
longint phase_set[NumLinks] = '{default: -1};

real latest_min = 1e9;
real latest_max = -1e9;
real other_min = 1e9;
real other_max = -1e9;

function automatic int link_skew(input int n);
  return int'(last_status[n][6:0]) - sm_active(ActOffset) - sm_active(ActRefGuard);
endfunction

function automatic longint phase_near(input longint edge_ps, input int spread_ps,
                                      inout int unsigned state);
  longint d;
  d = longint'(xorshift(state) % (2 * spread_ps + 1)) - spread_ps;
  return ((edge_ps + d) % CorePeriodPs + CorePeriodPs) % CorePeriodPs;
endfunction

task automatic set_phase(input int n, input longint phase_ps, input int jitter_ps);
  link_phase_ps[n]  = phase_ps;
  link_jitter_ps[n] = jitter_ps;
  phase_set[n]      = phase_ps;
endtask

task automatic set_guard(input int guard);
  wr(RegAlignControl, 32'(guard));
  wait_x(2);
  check(sm_active(ActGuard) == guard, $sformatf("ALIGN_CONTROL guard %0d in force in the model", guard
        ));
endtask

// latency of every link since the last sm_latency_reset, split into the latest link and the others
task automatic latency_report(input string label, input bit require, input real limit,
                              output real mn[NumLinks], output real mx[NumLinks]);
  longint cnt;
  for (int n = 0; n < NumLinks; n++) begin
    int skew;
    smd_latency(n, mn[n], mx[n], cnt);
    skew = link_skew(n);
    $display("[tb] %s link %2d: phase %5d ps, skew %2d, %4d stubs, latency %.4f to %.4f crossings", label,
             n, phase_set[n], skew, cnt, mn[n], mx[n]);
    if (cnt > 0 && skew == 0) begin
      if (mn[n] < latest_min) latest_min = mn[n];
      if (mx[n] > latest_max) latest_max = mx[n];
    end else if (cnt > 0) begin
      if (mn[n] < other_min) other_min = mn[n];
      if (mx[n] > other_max) other_max = mx[n];
    end
    if (require) begin
      check(cnt > 0, $sformatf("%s: link %0d latency measured", label, n));
      check(cnt == 0 || mx[n] - mn[n] < 1e-6, $sformatf(
            "%s: link %0d latency constant (%.4f to %.4f)", label, n, mn[n], mx[n]));
      check(cnt == 0 || mx[n] <= limit + 1e-9, $sformatf(
            "%s: link %0d latency %.4f crossings, at most %.1f", label, n, mx[n], limit));
    end
  end
endtask

task automatic latency_summary();
  if (latest_max < 0) $display("[tb] latest link: no latency measured");
  else
    $display("[tb] latest link: latency %.4f to %.4f crossings (%.1f to %.1f ns)", latest_min,
             latest_max, latest_min * 25.0, latest_max * 25.0);
  if (other_max < 0) $display("[tb] other links: no latency measured");
  else
    $display("[tb] other links, less their skew: latency %.4f to %.4f crossings (%.1f to %.1f ns)",
             other_min, other_max, other_min * 25.0, other_max * 25.0);
endtask

// every rx domain held in reset while the clocks move to new phases, then a realign-all
task automatic rephase_links(input longint phase[NumLinks], input int jitter_ps);
  accept_ppm = 0;
  drain();
  sm_link_unknown(-1);
  for (int n = 0; n < NumLinks; n++) begin
    @(negedge rx_clk[n]);
    rx_rst_n[n] = 1'b0;
  end
  for (int n = 0; n < NumLinks; n++) if (phase[n] >= 0) set_phase(n, phase[n], jitter_ps);
  wait_x(40);
  for (int n = 0; n < NumLinks; n++) begin
    @(negedge rx_clk[n]);
    rx_rst_n[n] = 1'b1;
  end
  wait_x(20);
  realign_all();
endtask

// Transmitters run the short orbit from the start, and the core takes it through a Resync. The
// crossing counter is reset just before, so that it lies inside the new orbit when that applies.
task automatic bring_up_short_orbit();
  logic [31:0] v;
  longint lo, hi, r;
  for (int n = 0; n < NumLinks; n++) link_orbit[n] = ShortOrbit;
  power_up();
  wr(RegOrbitLength, ShortOrbit);
  r = w_now + 10;
  at(r - 3, 0, CmdBcrCode);
  at(r, 0, CmdResyncCode);
  wait_until(r + 20);
  rd(RegShadowStatus, v);
  check(v[1:0] == 2'b01, $sformatf("SHADOW_STATUS %0b after the Resync, expected applied", v[1:0]));
  check(sm_active(ActOrbit) == ShortOrbit, "short orbit active in the model");
  wait_aligned(r, ShortOrbit + 200, lo, hi);
  realign_all();
endtask

// the receive clock phase swept over the core period, every link at its own phase in each step;
// with convert set, each step is measured again with coordinate conversion on for every link
task automatic test_latency(input bit convert = 1'b0);
  longint points[$];
  longint phase[NumLinks];
  real mn[NumLinks], mx[NumLinks];
  int unsigned seed;
  int unsigned rng;
  int rotate, slots;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  rng = seed * 32'h1B87_3593 + 32'h6A09_E667;
  for (int d = -100; d <= 100; d += 10) points.push_back((CorePeriodPs + d) % CorePeriodPs);
  for (int d = -100; d <= 100; d += 10) points.push_back(CorePeriodPs / 2 + d);
  for (int j = 1; j <= 9; j++) points.push_back(100 + 605 * j);
  for (int j = 1; j <= 9; j++) points.push_back(CorePeriodPs / 2 + 100 + 605 * j);
  points.sort();
  slots = SweepSteps * NumLinks;
  rotate = int'(seed * 7) % points.size();
  $display("[tb] %0d phase points, %0d steps of %0d links, jitter %0d ps peak", points.size(),
           SweepSteps, NumLinks, SweepJitterPs);

  quality_mode = 1;
  for (int n = 0; n < NumLinks; n++) set_phase(n, points[(n*points.size()/slots+rotate)%points.size()],
                                               SweepJitterPs);
  bring_up_short_orbit();
  if (convert) begin
    coord_checking = 1'b1;
    coord_fill_all(rng);
  end
  for (int step = 0; step < SweepSteps; step++) begin
    if (step > 0) begin
      for (int n = 0; n < NumLinks; n++)
        phase[n] = points[((step * NumLinks + n) * points.size() / slots + rotate) % points.size()];
      rephase_links(phase, SweepJitterPs);
    end
    check(sm_active(ActRefGuard) == 0 && sm_active(ActOffset) == 0, "guard and offset at 0");
    wait_x(sm_active(ActDepth) + 16);
    sm_latency_reset();
    accept_ppm = 25000;
    tready_low_pct = 10;
    wait_x(400);
    latency_report($sformatf("step %0d", step), 1'b1, LatencyLimit, mn, mx);
    if (convert) coord_latency_step(step, mn, mx);
  end
  latency_summary();
  if (convert) begin
    logic [31:0] v;
    coord_report();
    rd_counter(CoordCounterCorrected, v);
    check(v[15:0] == 0, $sformatf("%0d corrected table words counted after the fill", v[15:0]));
    rd_counter(CoordCounterUncorrectable, v);
    check(v[15:0] == 0, $sformatf("%0d uncorrectable table words counted after the fill", v[15:0]));
  end
  check(latest_max <= LatencyLimit + 1e-9, $sformatf(
        "latest link latency %.4f crossings, at most %.1f", latest_max, LatencyLimit));
  check(other_max <= LatencyLimit + 1e-9, $sformatf(
        "other links latency %.4f crossings, at most %.1f", other_max, LatencyLimit));
  check(latest_max > 0, "latest link latency measured");
endtask

// every link within 50 ps of a core rising edge, with jitter, for 100,000 crossings of traffic
task automatic test_near_edge();
  logic [31:0] v;
  logic [31:0] d[];
  bit ok;
  longint cap, frames0, exact0, frags0, frag_exact0, errored0, oos0, w0;
  int unsigned state;
  int unsigned seed;
  real mn[NumLinks], mx[NumLinks];
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  state = seed * 32'h5851_F42D + 32'h1405_7B7E;
  for (int n = 0; n < NumLinks; n++)
    set_phase(n, phase_near(0, NearEdgePs, state), NearEdgeJitterPs);
  bring_up();
  wait_x(sm_active(ActDepth) + 16);
  wr(RegCommand, 32'((1 << CmdBitClearCounters) | (1 << CmdBitClearLatched)));
  wr(RegAlarm, 32'h3FFFF, 1'b0);
  sm_latency_reset();
  frames0 = smd_stat(StatFrames);
  exact0 = smd_stat(StatFramesExact);
  frags0 = smd_stat(StatFragments);
  frag_exact0 = smd_stat(StatFragmentsExact);
  errored0 = smd_stat(StatErroredWords);
  oos0 = smd_stat(StatOutOfSync);
  w0 = w_now;
  tready_low_pct = 10;
  accept_ppm = 25000;
  wait_x(NearEdgeCrossings);
  accept_ppm = 0;
  drain();
  $display("[tb] near edge: %0d crossings of traffic from crossing %0d", w_now - w0, w0);

  // receiver, aligner and monitor all clean
  u_i2c.reg_read(RegLinkMasked, 6, d, ok, cap);
  check(ok, "I2C burst read from LINK_MASKED to ALARM");
  if (ok) begin
    check(d[0][15:0] == 16'h0, $sformatf("LINK_MASKED %04x", d[0][15:0]));
    check(d[1][15:0] == 16'h0, $sformatf("LINK_OUT_OF_RANGE %04x", d[1][15:0]));
    check(d[5][AlarmLinkOutOfSync] == 1'b0, "no link out-of-sync alarm");
    check(d[5][AlarmLinkError] == 1'b0, "no link error word alarm");
    check(d[5][AlarmOutOfRange] == 1'b0, "no link out-of-range alarm");
    $display("[tb] ALARM %05x", d[5][17:0]);
  end
  u_i2c.reg_read(RegLinkLatchedBase, NumLinks, d, ok, cap);
  check(ok, "I2C burst read of LINK_LATCHED");
  for (int n = 0; n < NumLinks; n++)
    check(ok && d[n][5:0] == 6'h0, $sformatf("link %0d LINK_LATCHED %02x", n, ok ? d[n][5:0] : 6'h3F));
  rd_counter(CounterBaseMonitor + MonRxError, v);
  check(v[15:0] == 0, $sformatf("%0d crossings with a receiver word not clean", v[15:0]));
  rd_counter(CounterBaseMonitor + MonLinkError, v);
  check(v[15:0] == 0, $sformatf("%0d crossings with an errored link word", v[15:0]));
  rd_counter(CounterBaseMonitor + MonOutOfSync, v);
  check(v[15:0] == 0, $sformatf("%0d out-of-sync declarations", v[15:0]));

  // the model saw every frame and fragment exact
  check(smd_stat(StatErroredWords) == errored0, $sformatf(
        "%0d errored words in the rows", smd_stat(StatErroredWords) - errored0));
  check(smd_stat(StatOutOfSync) == oos0, "the model saw no out-of-sync declaration");
  check(smd_stat(StatFramesExact) - exact0 == smd_stat(StatFrames) - frames0, $sformatf(
        "%0d of %0d frames fully predicted", smd_stat(StatFramesExact) - exact0,
        smd_stat(StatFrames) - frames0));
  check(smd_stat(StatFragmentsExact) - frag_exact0 == smd_stat(StatFragments) - frags0, $sformatf(
        "%0d of %0d fragments compared word for word", smd_stat(StatFragmentsExact) - frag_exact0,
        smd_stat(StatFragments) - frags0));
  check(smd_stat(StatFragments) - frags0 > 1000, "fragments of the run received");
  latency_report("near edge", 1'b1, LatencyLimit, mn, mx);
  latency_summary();
endtask

// The latest link loses its signal and its receiver is reset; the transmitter keeps its timing, so
// the link returns at the same arrival and is readmitted with the guard at 0.
task automatic relock_case(input string label, input int link);
  logic [31:0] d[];
  logic [31:0] v, status0;
  bit ok;
  longint cap;
  int orbit;
  orbit = sm_active(ActOrbit);
  status0 = last_status[link];
  check(status0[9:8] == 2'd1 && link_skew(link) == 0, $sformatf(
        "%s: link %0d aligned as the latest link (LINK_STATUS %08x)", label, link, status0));
  wr(RegCommand, 32'(1 << CmdBitClearCounters));
  wr(RegAlarm, 32'h3FFFF, 1'b0);
  tready_low_pct = 10;
  accept_ppm = 25000;
  $display("[tb] %s: link %0d loses its signal at crossing %0d", label, link, w_now);
  link_los[link] = 300;
  wait_x(60);
  @(negedge rx_clk[link]);
  rx_rst_n[link] = 1'b0;
  sm_link_restart(link, $time + 40 * CorePeriodPs);
  repeat (40) @(negedge rx_clk[link]);
  rx_rst_n[link] = 1'b1;
  wait_x(2 * orbit + 800);

  u_i2c.reg_read(RegLinkMasked, 6, d, ok, cap);
  check(ok && d[0][15:0] == 16'h0, $sformatf(
        "%s: LINK_MASKED %04x, link %0d readmitted", label, ok ? d[0][15:0] : 16'hFFFF, link));
  check(ok && d[1][15:0] == 16'h0, $sformatf(
        "%s: LINK_OUT_OF_RANGE %04x", label, ok ? d[1][15:0] : 16'hFFFF));
  check(ok && d[5][AlarmOutOfRange] == 1'b0, $sformatf("%s: no out-of-range alarm", label));
  rd(RegLinkStatusBase + link, v);
  check(v[9:8] == 2'd1 && v[23:12] == status0[23:12] && v[6:0] == status0[6:0], $sformatf(
        "%s: link %0d back with LINK_STATUS %08x, was %08x", label, link, v, status0));
  rd_counter(CounterBaseAlign + AlignCountersPerLink * link + AlignCntOutOfSync, v);
  check(v[15:0] == 1, $sformatf("%s: link %0d out-of-sync count %0d, expected 1", label, link, v[15:0]
        ));
  rd_counter(CounterBaseAlign + AlignCountersPerLink * link + AlignCntReadmit, v);
  check(v[15:0] == 1, $sformatf("%s: link %0d readmission count %0d, expected 1", label, link, v[15:0]
        ));
  check(sm_link_state(link) == LsAligned, $sformatf(
        "%s: the model readmitted link %0d (state %0d)", label, link, sm_link_state(link)));
  $display("[tb] %s: link %0d shown again from row %0d", label, link, sm_link_first_seen(link));
  check(smd_stat(StatOutOfRange) == 0, "the model found no link out of range");
endtask

task automatic test_relock_latest();
  longint phase[NumLinks];
  int unsigned state;
  int unsigned seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  state = seed * 32'h2C1B_3C6D + 32'h297A_2D39;
  link_offset[LatestLink] = LatestOffset;
  set_phase(LatestLink, phase_near(0, NearEdgePs, state), NearEdgeJitterPs);
  bring_up();
  wait_x(sm_active(ActDepth) + 16);
  relock_case("near edge", LatestLink);

  for (int n = 0; n < NumLinks; n++) phase[n] = -1;
  phase[LatestLink] = phase_near(CorePeriodPs / 2, NearEdgePs, state);
  rephase_links(phase, NearEdgeJitterPs);
  wait_x(sm_active(ActDepth) + 16);
  relock_case("mid period", LatestLink);
  accept_ppm = 25000;
  wait_x(1000);
endtask

// the latest link slips one crossing late
task automatic late_slip_case(input int guard, input bit expect_out);
  logic [31:0] d[];
  logic [31:0] v, status0;
  bit ok;
  longint cap, found0;
  int orbit, link;
  link = LatestLink;
  orbit = sm_active(ActOrbit);
  status0 = last_status[link];
  check(status0[9:8] == 2'd1 && int'(status0[6:0]) == guard, $sformatf(
        "guard %0d: latest link %0d aligned with delay %0d", guard, link, status0[6:0]));
  wr(RegCommand, 32'(1 << CmdBitClearCounters));
  wr(RegAlarm, 32'h3FFFF, 1'b0);
  found0 = smd_stat(StatOutOfRange);
  tready_low_pct = 10;
  accept_ppm = 25000;
  $display("[tb] guard %0d: link %0d slips one crossing late at crossing %0d", guard, link, w_now);
  link_slip[link] = -1;
  wait_x(2 * orbit + 800);

  u_i2c.reg_read(RegLinkMasked, 6, d, ok, cap);
  check(ok, "I2C burst read from LINK_MASKED to ALARM");
  if (ok) begin
    check(d[0][15:0] == (expect_out ? 16'(1 << link) : 16'h0), $sformatf(
          "guard %0d: LINK_MASKED %04x", guard, d[0][15:0]));
    check(d[1][15:0] == (expect_out ? 16'(1 << link) : 16'h0), $sformatf(
          "guard %0d: LINK_OUT_OF_RANGE %04x", guard, d[1][15:0]));
    check(d[5][AlarmOutOfRange] == expect_out, $sformatf(
          "guard %0d: out-of-range alarm %0d", guard, d[5][AlarmOutOfRange]));
  end
  rd(RegLinkStatusBase + link, v);
  if (expect_out)
    check(v[9:8] == 2'd2, $sformatf("guard %0d: LINK_STATUS %08x shows out of range", guard, v));
  else
    check(v[9:8] == 2'd1 && int'(v[6:0]) == guard - 1 && v[23:12] == 12'((status0[23:12] + 1) % orbit),
          $sformatf("guard %0d: LINK_STATUS %08x, readmitted with delay %0d one crossing later", guard,
                    v, guard - 1));
  rd_counter(CounterBaseAlign + AlignCountersPerLink * link + AlignCntOutOfSync, v);
  check(v[15:0] == 1, $sformatf("guard %0d: out-of-sync count %0d, expected 1", guard, v[15:0]));
  rd_counter(CounterBaseAlign + AlignCountersPerLink * link + AlignCntReadmit, v);
  check(v[15:0] == (expect_out ? 0 : 1), $sformatf(
        "guard %0d: readmission count %0d, expected %0d", guard, v[15:0], expect_out ? 0 : 1));
  rd_counter(CounterBaseMonitor + MonOutOfRange, v);
  check(v[15:0] == 16'(smd_stat(StatOutOfRange) - found0), $sformatf(
        "guard %0d: %0d out-of-range findings counted, model %0d", guard, v[15:0],
        smd_stat(StatOutOfRange) - found0));
  check(smd_stat(StatOutOfRange) - found0 == (expect_out ? 1 : 0), $sformatf(
        "guard %0d: the model found link %0d out of range %0d times", guard, link,
        smd_stat(StatOutOfRange) - found0));
  check(sm_link_state(link) == (expect_out ? LsOutOfRange : LsAligned), $sformatf(
        "guard %0d: model state of link %0d %0d", guard, link, sm_link_state(link)));
endtask

task automatic test_late_slip();
  logic [31:0] v;
  logic [31:0] status_before[NumLinks];
  link_offset[LatestLink] = LatestOffset;
  bring_up();
  wait_x(sm_active(ActDepth) + 16);
  late_slip_case(0, 1'b1);

  // a realign-all with a guard of 2 readmits it and moves every other link three crossings
  accept_ppm = 0;
  for (int n = 0; n < NumLinks; n++) status_before[n] = last_status[n];
  set_guard(2);
  realign_all();
  rd(RegLinkMasked, v);
  check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x after the realign-all", v[15:0]));
  for (int n = 0; n < NumLinks; n++)
    check(int'(last_status[n][6:0]) == (n == LatestLink ? 2 : int'(status_before[n][6:0]) + 3), $sformatf(
          "link %0d delay %0d after the realign-all, was %0d", n, last_status[n][6:0],
          status_before[n][6:0]));
  wait_x(sm_active(ActDepth) + 16);

  // with a guard of 2 the same slip is readmitted
  late_slip_case(2, 1'b0);
  accept_ppm = 25000;
  wait_x(500);
endtask

// guard 3 with the links spread over 63 crossings: all admitted, latency up by the guard
task automatic test_guard();
  logic [31:0] v;
  real mn0[NumLinks], mx0[NumLinks], mn[NumLinks], mx[NumLinks];
  int unsigned state;
  int unsigned seed;
  longint phase;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  state = seed * 32'h3C6E_F372 + 32'hA54F_F53A;
  // one phase for every link, so the arrivals are spread by the offsets alone
  phase = longint'(xorshift(state) % CorePeriodPs);
  for (int n = 0; n < NumLinks; n++) begin
    set_phase(n, phase, 0);
    link_offset[n] = 1 + int'(xorshift(state) % 62);
  end
  link_offset[0] = 0;
  link_offset[1] = 63;
  quality_mode = 1;
  bring_up();
  check(int'(last_status[0][6:0]) == 63 && int'(last_status[1][6:0]) == 0, $sformatf(
        "guard 0: delays %0d and %0d of links 0 and 1", last_status[0][6:0], last_status[1][6:0]));
  wait_x(sm_active(ActDepth) + 16);
  sm_latency_reset();
  accept_ppm = 25000;
  wait_x(1000);
  latency_report("guard 0", 1'b1, LatencyLimit, mn0, mx0);

  accept_ppm = 0;
  set_guard(3);
  realign_all();
  rd(RegLinkMasked, v);
  check(v[15:0] == 16'h0, $sformatf("guard 3: LINK_MASKED %04x", v[15:0]));
  rd(RegLinkOutOfRange, v);
  check(v[15:0] == 16'h0, $sformatf("guard 3: LINK_OUT_OF_RANGE %04x", v[15:0]));
  check(int'(last_status[0][6:0]) == 66 && int'(last_status[1][6:0]) == 3, $sformatf(
        "guard 3: delays %0d and %0d of links 0 and 1", last_status[0][6:0], last_status[1][6:0]));
  wait_x(sm_active(ActDepth) + 16);
  sm_latency_reset();
  accept_ppm = 25000;
  wait_x(1000);
  latency_report("guard 3", 1'b1, LatencyLimit + 3.0, mn, mx);
  for (int n = 0; n < NumLinks; n++)
    check(mx[n] - mx0[n] > 3.0 - 1e-6 && mx[n] - mx0[n] < 3.0 + 1e-6, $sformatf(
          "link %0d latency %.4f at guard 3, %.4f at guard 0", n, mx[n], mx0[n]));
  latency_summary();
endtask

// After a re-phase the latency is restored to within one core cycle, latest link and others alike.
task automatic rephase_latency(input int k, input real mx0[NumLinks]);
  real mn[NumLinks], mx[NumLinks];
  latency_report($sformatf("after re-phase %0d", k), 1'b1, LatencyLimit, mn, mx);
  for (int n = 0; n < NumLinks; n++)
    check(mx[n] - mx0[n] <= 0.5 + 1e-6 && mx0[n] - mx[n] <= 0.5 + 1e-6, $sformatf(
          "link %0d latency %.4f after re-phase %0d, %.4f before, within one core cycle", n, mx[n], k,
          mx0[n]));
  latency_summary();
endtask
