import "DPI-C" function int sm_align_wait(
  output longint w_start,
  output longint w_end
);
import "DPI-C" function int sm_shadow_status();
import "DPI-C" function longint smr_moves(input int link);
import "DPI-C" function longint smr_order_errors(input int link);
import "DPI-C" function longint sm_realign_done();

int unsigned reg_rng;

localparam logic [31:0] AlarmAll = 32'h0003_FFFF;
localparam logic [31:0] AlarmTimeoutBit = 32'(1 << AlarmAlignTimeout);
localparam logic [31:0] PatternLoop = 32'h0000_0100;
localparam logic [31:0] SyncControlReset = 32'h0000_1008;
localparam logic [31:0] RxControlReset = 32'd4;
localparam logic [31:0] AlignTimeoutReset = 32'h0000_4000;

// irq_o in the middle of the first three cycles of every crossing, kept while traced; the crossing
// count moves on at the negative edge in the middle of phase 0
bit irq_trace = 0;
logic [2:0] irq_cycles[longint];

always @(negedge clk_core)
  if (irq_trace) begin
    longint cycle;
    #1;
    cycle = (longint'($time) - 1 - (t_now_crossing - CorePeriodPs / 2)) / CorePeriodPs;
    if (!irq_cycles.exists(w_now)) irq_cycles[w_now] = 'x;
    if (cycle >= 0 && cycle < 3) irq_cycles[w_now][cycle] = irq;
  end

// a random delay, so that the last data bit of the next write falls at any phase of a crossing
task automatic reg_phase();
  #(longint'(xorshift(reg_rng) % 25000));
endtask

function automatic longint reg_crossing_of_write();
  return u_i2c.write_sampled_w + 1;
endfunction

// irq_o in the middle of the first (phase 0) or second cycle of crossing w, -1 if not traced
function automatic int irq_in(input longint w, input int cycle);
  if (!irq_cycles.exists(w) || $isunknown(irq_cycles[w][cycle])) return -1;
  return int'(irq_cycles[w][cycle]);
endfunction

// the first crossing from w_from on whose second cycle shows irq_o at level
function automatic longint irq_first(input longint w_from, input longint w_to, input bit level);
  for (longint w = w_from; w <= w_to; w++) if (irq_in(w, 1) == int'(level)) return w;
  return -1;
endfunction

task automatic rd_link_counter(input int link, input int kind, output int value);
  logic [31:0] v;
  rd_counter(CounterBaseRx + RxCountersPerLink * link + kind, v);
  value = int'(v[15:0]);
endtask

task automatic rd_align_counter(input int link, input int kind, output int value);
  logic [31:0] v;
  rd_counter(CounterBaseAlign + AlignCountersPerLink * link + kind, v);
  value = int'(v[15:0]);
endtask

// hand-over that reads the status of the first links only; the others must be disabled
task automatic handover_first(input int links, input longint disc_lo, input longint disc_hi);
  logic [31:0] d[];
  logic [31:0] masked;
  bit ok;
  longint cap;
  u_i2c.reg_read(RegAlignReference, 2, d, ok, cap);
  check(ok, "I2C burst read of ALIGN_REFERENCE and LINK_MASKED");
  last_reference = ok ? d[0] : '0;
  masked = ok ? d[1] : '1;
  u_i2c.reg_read(RegLinkStatusBase, links, d, ok, cap);
  check(ok, "I2C burst read of LINK_STATUS");
  for (int n = 0; n < NumLinks; n++) begin
    last_status[n] = n < links ? (ok ? d[n] : '0) : 32'h0000_0300;
    smd_link_status(n, last_status[n]);
  end
  $display("[tb] hand-over at crossing %0d: reference %08x, masked %04x, discontinuity in %0d..%0d",
           w_now, last_reference, masked[15:0], disc_lo, disc_hi);
  void'(smd_align(w_now + 1, last_reference, masked, disc_lo, disc_hi));
endtask

task automatic midrun_throttle();
  int count;
  longint t0;
  logic [31:0] v;
  accept_ppm = 0;
  drain();
  reg_phase();
  wr(RegThrottle, 32'h0000_0400 | 32'd10);
  tready_stall = 1;
  wait_x(20);
  t0 = w_now + 10;
  for (int i = 0; i < 14; i++) at(t0 + 12 * i, 1, CmdIdleCode);
  // the entries in use before each accept, against the marks high 10 and low 4
  for (int i = 0; i <= 14; i++) begin
    wait_until(t0 + 12 * i - 1);
    count = sm_outstanding();
    check(count == i, $sformatf("%0d fragments outstanding before accept %0d", count, i));
    check(throttle == (i >= 10), $sformatf(
          "throttle_o %0d with %0d entries in use, high mark 10", throttle, i));
  end
  rd(RegReadoutStatus, v);
  check(v[6:0] == 7'(sm_outstanding()) && v[8], $sformatf(
        "READOUT_STATUS %08x with %0d entries in use and throttle set", v, sm_outstanding()));

  // raising the high mark over the count keeps throttle_o set until the count falls to the low mark
  reg_phase();
  wr(RegThrottle, 32'h0000_0500 | 32'd20);
  wait_x(20);
  check(throttle == 1'b1, "throttle_o held with the high mark raised above the count");
  tready_stall = 0;
  drain();
  wait_x(20);
  check(throttle == 1'b0, "throttle_o cleared once the queue drained");
endtask

task automatic midrun_pattern(input int link_a, input int link_b);
  logic [31:0] word;
  // two words for each of two links, the best quality on link_a
  for (int l = 0; l < 2; l++) begin
    wr(RegPatternAddr, 32'h8000_0000 | 32'((l == 0 ? link_a : link_b) << 8));
    for (int i = 0; i < 2; i++) begin
      word = xorshift(reg_rng);
      word[31] = 1'b1;
      word[15] = 1'b0;
      word[27:23] = l == 0 ? 5'b1_1111 : 5'b1_1110;
      wr(RegPatternData, word);
    end
  end

  // playback of word 0 in a loop on link_a, link_b added, then words 0 and 1 on link_b alone, then
  // stopped
  reg_phase();
  wr(RegPatternControl, PatternLoop);
  reg_phase();
  wr(RegPatternEnable, 32'(1 << link_a));
  reg_phase();
  wr(RegCommand, 32'(1 << CmdBitPatternStart));
  wait_x(60);
  reg_phase();
  wr(RegPatternEnable, 32'((1 << link_a) | (1 << link_b)));
  wait_x(60);
  reg_phase();
  wr(RegPatternControl, PatternLoop | 32'd1);
  wait_x(60);
  reg_phase();
  wr(RegPatternEnable, 32'(1 << link_b));
  wait_x(60);
  check(smp_playing(w_now - 10, w_now) == 1, "playback running before the stop");
  reg_phase();
  wr(RegCommand, 32'(1 << CmdBitPatternStop));
  wait_x(60);
  check(smp_playing(w_now - 10, w_now) == 0, "playback stopped by COMMAND bit 2");
endtask

// ALIGN_CONTROL, ALIGN_TIMEOUT and IRQ_MASK around a realign-all with one link without signal
task automatic midrun_realign(input int quiet_link);
  logic [31:0] v;
  longint w0, lo, hi, start, wend, rise, s;
  int timeout, count0, count1, guard, min_auto, lat;
  logic [31:0] d[];
  bit ok;
  longint cap;
  accept_ppm = 0;
  drain();
  guard = 1 + int'(xorshift(reg_rng) % 3);
  rd_counter(CounterBaseMonitor + MonAlignTimeout, v);
  count0 = int'(v[15:0]);
  wr(RegAlarm, AlarmAll, 1'b0);
  reg_phase();
  wr(RegIrqMask, AlarmAll & ~AlarmTimeoutBit);
  reg_phase();
  wr(RegAlignControl, 32'(guard));
  reg_phase();
  wr(RegAlignTimeout, 32'(300 + xorshift(reg_rng) % 64));
  link_los[quiet_link] = 1_000_000;
  wait_x(8);
  irq_trace = 1;
  check(irq == 1'b0, "irq_o low before the realign-all");
  reg_phase();
  wr(RegCommand, 32'(1 << CmdBitRealign));
  w0 = reg_crossing_of_write();
  wait_aligned(w0, 0, lo, hi, 1'b1);
  handover(w0, hi);
  timeout = sm_align_wait(start, wend);
  check(timeout == 1 && start == w0, $sformatf(
        "model: realign-all from crossing %0d ends its wait in %0d with timeout %0d", start, wend, timeout));
  rise = irq_first(w0, w_now, 1'b1);
  check(rise == wend || rise == wend + 1, $sformatf(
        "irq_o set in crossing %0d, the wait timed out in crossing %0d", rise, wend));
  check(irq_first(w0, wend - 1, 1'b1) < 0, "irq_o low through the wait");
  rd(RegAlarm, v);
  check(v[AlarmAlignTimeout], $sformatf("ALARM %05x has the alignment timeout bit", v));
  rd_counter(CounterBaseMonitor + MonAlignTimeout, v);
  count1 = int'(v[15:0]);
  check(count1 == count0 + 1, $sformatf("alignment timeouts counted %0d, expected %0d", count1,
                                        count0 + 1));
  check(last_status[quiet_link][9:8] == 2'd0, $sformatf(
        "link %0d without signal left masked (state %0d)", quiet_link, last_status[quiet_link][9:8]));

  // guard: the latest aligned link gets it as its automatic delay
  min_auto = 1000;
  for (int n = 0; n < NumLinks; n++)
    if (last_status[n][9:8] == 2'd1) begin
      lat = ((int'(last_reference[11:0]) - int'(last_status[n][23:12])) % sm_active(ActOrbit) +
             sm_active(ActOrbit)) % sm_active(ActOrbit);
      if (lat < min_auto) min_auto = lat;
    end
  check(min_auto == guard, $sformatf("smallest automatic delay %0d with guard %0d", min_auto, guard));

  // irq_o follows the mask from the second cycle of the crossing of the write
  reg_phase();
  wr(RegIrqMask, AlarmAll);
  s = reg_crossing_of_write();
  wait_x(4);
  check(irq_in(s, 0) == 1 && irq_in(s, 1) == 0, $sformatf(
        "IRQ_MASK in crossing %0d: irq_o %0d in its first cycle, %0d in its second", s, irq_in(s, 0),
        irq_in(s, 1)));
  reg_phase();
  wr(RegIrqMask, AlarmAll & ~AlarmTimeoutBit);
  s = reg_crossing_of_write();
  wait_x(4);
  check(irq_in(s, 0) == 0 && irq_in(s, 1) == 1, $sformatf(
        "IRQ_MASK in crossing %0d: irq_o %0d in its first cycle, %0d in its second", s, irq_in(s, 0),
        irq_in(s, 1)));
  // a write-one-to-clear of the alarm shows in irq_o from the next crossing
  reg_phase();
  wr(RegAlarm, AlarmTimeoutBit);
  s = reg_crossing_of_write();
  wait_x(4);
  check(irq_in(s, 0) == 1 && irq_in(s + 1, 0) == 0, $sformatf(
        "ALARM cleared in crossing %0d: irq_o %0d in it, %0d in the next", s, irq_in(s, 1),
        irq_in(s + 1, 0)));
  irq_trace = 0;
  irq_cycles.delete();
  wr(RegIrqMask, AlarmAll);
  wr(RegAlignTimeout, AlignTimeoutReset);
  link_los[quiet_link] = 0;
endtask

// COMMAND bits 3 and 4 with accepts on either side of the clear
task automatic midrun_clears(input int err_link);
  logic [31:0] v;
  longint s;
  int expected;
  accept_ppm = 0;
  drain();
  rd(RegLinkLatchedBase + 8'(err_link), v);
  check(v[5:0] != 0, $sformatf("link %0d latched statuses %02x after its word errors", err_link,
                                 v[5:0]));
  reg_phase();
  wr(RegCommand, 32'(1 << CmdBitClearLatched));
  wait_x(4);
  rd(RegLinkLatchedBase + 8'(err_link), v);
  check(v[5:0] == 0, $sformatf("link %0d latched statuses %02x after COMMAND bit 4", err_link,
                                 v[5:0]));

  // accepts are counted in the crossing after their own, so those of S - 1 are cleared and those of
  // S are counted
  fork
    begin
      @(u_i2c.write_sampled);
      s = u_i2c.write_sampled_w + 1;
      for (int i = -2; i <= 1; i++) at(s + i, 1, CmdIdleCode);
    end
  join_none
  reg_phase();
  wr(RegCommand, 32'(1 << CmdBitClearCounters));
  wait_x(20);
  rd_counter(CounterBaseMonitor + MonAccept, v);
  expected = 2;
  check(v[15:0] == 16'(expected), $sformatf(
        "accepts counted %0d after a clear in crossing %0d with accepts from %0d to %0d, expected %0d",
        v[15:0], s, s - 2, s + 1, expected));
  drain();
endtask

task automatic test_reg_midrun();
  int unsigned seed;
  int base, err_link, fault_link, off_link, link_a, link_b, count_before, count_after;
  logic [31:0] v;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  reg_rng = seed * 32'h2C1B_3C6D + 32'h297A_2D39;
  void'(xorshift(reg_rng));
  base = int'(xorshift(reg_rng) % NumLinks);
  err_link = base;
  fault_link = (base + 5) % NumLinks;
  off_link = (base + 9) % NumLinks;
  link_a = (base + 3) % NumLinks;
  link_b = (base + 11) % NumLinks;
  bring_up();
  wait_x(sm_active(ActDepth) + 16);
  tready_low_pct = 10;
  accept_ppm = 25000;

  // TRUNC_LIMIT
  reg_phase();
  wr_accepts_around(RegTruncLimit, 32'(6 + xorshift(reg_rng) % 8), -2, 1);
  wait_x(300);
  reg_phase();
  wr_accepts_around(RegTruncLimit, 32'd128, -1, 1);
  wait_x(100);

  // THROTTLE
  midrun_throttle();
  accept_ppm = 25000;

  // LINK_ENABLE cleared and set again
  reg_phase();
  wr_accepts_around(RegLinkEnable, 32'hFFFF & ~(32'h1 << off_link), -1, 2);
  wait_x(300);
  reg_phase();
  wr_accepts_around(RegLinkEnable, 32'hFFFF, -1, 2);
  wait_x(100);

  // SYNC_CONTROL: a single errored word makes the link out of sync
  link_err_ppm[err_link] = 20000;
  wait_x(300);
  count_before = int'(smd_stat(StatOutOfSync));
  reg_phase();
  wr(RegSyncControl, 32'h0000_0101);
  wait_x(400);
  count_after = int'(smd_stat(StatOutOfSync));
  check(count_after > count_before, $sformatf(
        "model: link %0d out of sync %0d times with both limits at 1", err_link,
        count_after - count_before));
  link_err_ppm[err_link] = 0;
  reg_phase();
  wr(RegSyncControl, SyncControlReset);

  // RX_CONTROL: five crossings with both markers wrong stay below a threshold of six
  reg_phase();
  wr(RegRxControl, 32'd6);
  wait_x(20);
  link_marker_fault[fault_link] = 5;
  wait_x(200);
  check(smr_moves(fault_link) == 0 && sm_link_state(fault_link) == LsAligned,
        "model: no word-phase move below the threshold, link kept aligned");

  // PATTERN_ENABLE, PATTERN_CONTROL and the pattern COMMAND bits during playback
  midrun_pattern(link_a, link_b);

  // COMMAND bits 3 and 4
  midrun_clears(err_link);

  // every link admitted again
  accept_ppm = 25000;
  wait_x(2 * sm_active(ActOrbit) + 500);
  rd(RegLinkMasked, v);
  check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x at the end", v[15:0]));
endtask

task automatic test_reg_realign();
  int unsigned seed;
  int quiet_link;
  logic [31:0] v;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  reg_rng = seed * 32'h1B87_3593 + 32'hCC9E_2D51;
  void'(xorshift(reg_rng));
  quiet_link = int'(xorshift(reg_rng) % NumLinks);
  bring_up();
  wait_x(sm_active(ActDepth) + 16);
  tready_low_pct = 10;
  accept_ppm = 25000;
  wait_x(200);
  midrun_realign(quiet_link);
  accept_ppm = 25000;
  wait_x(2 * sm_active(ActOrbit) + 500);
  rd(RegLinkMasked, v);
  check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x at the end", v[15:0]));
endtask

// A held WINDOW_SIZE write whose last data bit is sampled in the stretched crossing of a re-phase, with
// a Resync before it whose application the accepts delay to one crossing count_before, in or after the
// crossing the write takes effect in
task automatic shadow_stretched(input int offset, input int delta, input int window);
  bit ok;
  longint strobe_at, w, e0, w0, sample, took, resync, last_accept, applied, expected_apply;
  int k;
  longint lead_cycles;
  fork
    u_i2c.reg_write(RegWindowSize, 32'(window), ok, 1'b0, 1'b1);
    begin
      wait (u_i2c.parked);
      wait_x(20 + longint'((xorshift(reg_rng) >> 16) % 8));
      next_strobe_edge(strobe_at, w);
      lead_cycles = longint'(StretchFirstCycle + offset - SampleEndCycles);
      k = 14;
      while (strobe_at + (2 * k + lead_cycles) * CyclePs - CyclePs / 2 <= $time + CyclePs) k++;
      w0 = w + k;
      e0 = strobe_at + 2 * k * CyclePs;
      sample = e0 + longint'(StretchFirstCycle + offset) * CyclePs;
      u_i2c.release_at = sample - longint'(SampleEndCycles) * CyclePs - CyclePs / 2;
      took = w0 + 5 + (offset >= StretchCycles) - (offset < 0);
      // The strobes of w0 + 1 to w0 + 4 are misplaced and carry no command, so the Resync and the
      // accepts come before them. The last window stays open through last_accept + K + N - 1.
      resync = w0 - 8;
      last_accept = took + delta - MatchOffsetK - sm_active(ActWindow) - 1;
      expected_apply = took + delta;
      check(last_accept <= w0, $sformatf("accept %0d before the misplaced strobes from %0d", last_accept,
                                         w0 + 1));
      for (longint t = resync - 4; t <= last_accept; t++) at(t, 1, t == resync ? CmdResyncCode : CmdIdleCode);
      sm_frame_relax(w0, w0 + 5);
      until_edge(e0);
      check(w_now == w0, $sformatf("strobe edge of crossing %0d reached in crossing %0d", w0, w_now
            ));
      strobe_shift = 1;
      until_edge(sample);
      sm_reg_write_sampled(RegWindowSize, 32'(window), sample);
    end
  join
  check(ok, "held WINDOW_SIZE write acknowledged");
  check(sm_sampled_write_crossing() == took, $sformatf(
        "model takes the write sampled %0d cycles into the stretched crossing for crossing %0d, expected %0d",
        offset, sm_sampled_write_crossing(), took));
  wait_x(12);
  applied = smd_last_shadow_apply();
  check(applied == expected_apply, $sformatf(
        "model applies the shadow values in crossing %0d, expected %0d", applied, expected_apply));
  $display("[tb] WINDOW_SIZE %0d sampled %0d cycles into stretched crossing %0d takes effect in %0d, Resync applied in %0d (%0s)",
           window, offset, w0 + 4, took, applied, delta > 0 ? "applied" : "pending");
endtask

task automatic shadow_status_check(input string when);
  logic [31:0] v;
  rd(RegShadowStatus, v);
  check(v[1:0] == 2'(sm_shadow_status()), $sformatf(
        "SHADOW_STATUS %0b %0s, model %0b", v[1:0], when, sm_shadow_status()));
endtask

task automatic test_shadow_stretch();
  int unsigned seed;
  int window;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  reg_rng = seed * 32'h5851_F42D + 32'h4C95_7F2D;
  stretch_rng = reg_rng;
  power_up();
  wait_x(16);
  // every link masked, so the rows stay known through each re-phase and its realign-all
  wr(RegLinkEnable, 32'h0);
  at(w_now + 4, 0, CmdBcrCode);
  wait_x(sm_active(ActDepth) + 16);

  window = sm_active(ActWindow);
  for (int delta = -1; delta <= 1; delta++) begin
    int offset;
    offset = int'(xorshift(reg_rng) % StretchCycles);
    window = window % 8 + 1;
    shadow_stretched(offset, delta, window);
    wait_x(40);
    at(w_now + 4, 0, CmdBcrCode);
    wait_x(20);
    shadow_status_check("after the Resync");
    // accepts under the window size in force, then a second Resync applies a pending write
    for (int i = 0; i < 6; i++) at(w_now + 10 + 9 * i, 1, CmdIdleCode);
    wait_x(80);
    at(w_now + 4, 0, CmdResyncCode);
    wait_x(20);
    check(sm_active(ActWindow) == window, $sformatf(
          "window size %0d in force after the second Resync, written %0d", sm_active(ActWindow),
          window));
    shadow_status_check("after the second Resync");
    for (int i = 0; i < 6; i++) at(w_now + 10 + 9 * i, 1, CmdIdleCode);
    wait_x(80);
    drain();
  end
endtask

localparam int OrbitEndLinks = 4;

// an orbit change applied in the crossing whose row has aligned crossing a, with windows over the rows
// from one before the application to two after it
task automatic orbit_case(input int new_orbit, input int a);
  longint now, apply, resync;
  int old_orbit, a_now;
  accept_ppm = 0;
  drain();
  old_orbit = sm_active(ActOrbit);
  wr(RegOrbitLength, 32'(new_orbit));
  now = w_now + 40;
  a_now = sm_aligned_crossing(now);
  check(a_now >= 0, "aligned crossing known before the orbit change");
  apply = now + longint'(((a - a_now) % old_orbit + old_orbit) % old_orbit);
  resync = apply - 1;
  at(resync, 0, CmdResyncCode);
  at(apply + sm_active(ActDepth) - MatchOffsetK - 1, 1, CmdIdleCode);
  at(apply + sm_active(ActDepth) - MatchOffsetK, 1, CmdIdleCode);
  wait_until(apply + 1);
  check(smd_last_shadow_apply() == apply && sm_active(ActOrbit) == new_orbit, $sformatf(
        "orbit %0d applied in crossing %0d, expected %0d", sm_active(ActOrbit),
        smd_last_shadow_apply(), apply));
  $display("[tb] orbit %0d to %0d applied in crossing %0d, its row at aligned crossing %0d", old_orbit,
           new_orbit, apply, a);
  for (int n = 0; n < NumLinks; n++) link_orbit[n] = new_orbit;
  // the model follows the realign-all the new orbit starts, and the rows show whether it is right
  while (sm_realign_done() < 0 && w_now < apply + 3 * new_orbit) wait_x(20);
  check(sm_realign_done() > apply, $sformatf("model: realign-all of the orbit change admitted in %0d",
                                             sm_realign_done()));
  wait_x(sm_active(ActDepth) + 16);
  accept_ppm = 25000;
  wait_x(200);
endtask

task automatic test_orbit_end();
  int long_orbit, short_orbit;
  longint lo, hi;
  long_orbit = 600;
  short_orbit = 500;
  power_up();
  wr(RegLinkEnable, 32'((1 << OrbitEndLinks) - 1));
  wr(RegAlignControl, 32'd2);
  wait_x(16);
  at(w_now + 2, 0, CmdBcrCode);
  wait_x(4);
  wait_aligned(w_release, 0, lo, hi);
  handover_first(OrbitEndLinks, lo, hi);
  wait_x(sm_active(ActDepth) + 16);
  tready_low_pct = 10;
  accept_ppm = 25000;
  wait_x(200);

  // a short orbit first, applied mid-orbit
  orbit_case(long_orbit, 1000);
  // the last crossing of the old orbit and the two before it, for a longer and a shorter new orbit
  for (int back = 1; back <= 3; back++) begin
    orbit_case(short_orbit, long_orbit - back);
    orbit_case(long_orbit, short_orbit - back);
  end
  // the last crossing of the new, shorter orbit and the two before it
  for (int back = 1; back <= 3; back++) begin
    orbit_case(short_orbit, short_orbit - back);
    orbit_case(long_orbit, short_orbit / 2);
  end
  // the registers after the last realign-all
  wait_aligned(w_now - 4000, 0, lo, hi);
  handover_first(OrbitEndLinks, lo, hi);
  wait_x(200);
endtask

// crossings with both order markers wrong on one link, against RX_CONTROL; the receiver counts a stub
// with any wrong marker as an order error
task automatic order_burst(input int link, input int slip, input int crossings, input bit moves,
                           inout int order_count);
  int order1;
  longint moves0, model0, start;
  accept_ppm = 25000;
  reg_phase();
  wr(RegRxControl, 32'(slip));
  wait_x(20);
  moves0 = smr_moves(link);
  model0 = smr_order_errors(link);
  // windows over the rows of the burst
  for (int i = 0; i < 8; i++) at(w_now + sm_active(ActDepth) + 4 * i, 1, CmdIdleCode);
  link_marker_fault[link] = crossings;
  wait_x(sm_active(ActDepth) + 100);
  check((smr_moves(link) > moves0) == moves, $sformatf(
        "model: %0d word-phase moves on link %0d for %0d crossings with threshold %0d",
        smr_moves(link) - moves0, link, crossings, slip));
  rd_link_counter(link, RxCntOrderError, order1);
  check(longint'(order1 - order_count) == smr_order_errors(link) - model0, $sformatf(
        "link %0d: %0d order errors counted for %0d crossings with threshold %0d, model %0d", link,
        order1 - order_count, crossings, slip, smr_order_errors(link) - model0));
  $display("[tb] link %0d, %0d crossings with both markers wrong, threshold %0d: %0d order errors, %0d word-phase moves",
           link, crossings, slip, order1 - order_count, smr_moves(link) - moves0);
  order_count = order1;
  // readmitted within two orbits, as the frames show it to the model
  start = w_now;
  while (sm_link_state(link) != LsAligned && w_now - start < 2 * sm_active(ActOrbit) + 500)
    wait_x(50);
  check(sm_link_state(link) == LsAligned, $sformatf("link %0d readmitted within two orbits", link));
endtask

task automatic test_order_slip();
  int unsigned seed;
  int link, count, order_count;
  longint oos0;
  logic [31:0] v;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  reg_rng = seed * 32'h7FEB_352D + 32'h846C_A68B;
  void'(xorshift(reg_rng));
  link = int'(xorshift(reg_rng) % NumLinks);
  bring_up();
  wait_x(sm_active(ActDepth) + 16);
  tready_low_pct = 10;
  oos0 = smd_stat(StatOutOfSync);
  rd_link_counter(link, RxCntOrderError, order_count);
  // below the threshold: errored words only
  order_burst(link, 6, 5, 1'b0, order_count);
  check(smd_stat(StatOutOfSync) == oos0, "model: no out-of-sync below the threshold");
  // at the threshold: the word phase moves and back, and the FIFO restarts
  order_burst(link, 5, 5, 1'b1, order_count);
  // 0 acts as 1
  order_burst(link, 0, 1, 1'b1, order_count);
  // over err_consecutive and under the threshold: out of sync by errored crossings, no move
  order_burst(link, 15, 10, 1'b0, order_count);
  rd_align_counter(link, AlignCntOutOfSync, count);
  check(count == 3, $sformatf("link %0d out of sync %0d times, expected 3", link, count));
  rd_link_counter(link, RxCntFifoSlip, count);
  check(count == 0, $sformatf("link %0d: %0d FIFO slips counted for word-phase moves", link, count));
  rd(RegLinkMasked, v);
  check(v[15:0] == 16'h0, $sformatf("LINK_MASKED %04x at the end", v[15:0]));
endtask
