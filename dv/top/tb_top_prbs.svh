// PRBS mode

import "DPI-C" function int sm_prbs_read_ok(
  input int what,
  input int index,
  input int unsigned value,
  input longint w_lo,
  input longint w_hi
);
import "DPI-C" function longint sm_prbs_value(
  input int what,
  input int index,
  input longint w
);
import "DPI-C" function longint sm_prbs_pin_boundary(
  input int link,
  input longint t_row_ps
);
import "DPI-C" function longint sm_prbs_stat(
  input int link,
  input int which
);

localparam int PrbsWhatStatus = 0;
localparam int PrbsWhatAlarm = 1;
localparam int PrbsWhatCounter = 2;
localparam int PrbsStatCounted = 2;
localparam int PrbsStatLosses = 3;
localparam int PrbsStatLocks = 4;

localparam int PrbsLinkCount = 4;
localparam int PrbsErrorLinkA = 6;
localparam int PrbsErrorLinkB = 13;
// stubs still reach the checker for this many crossings of PRBS mode
localparam int PrbsEnterRows = 8;
// the sequence still reaches the receiver for this many crossings after PRBS mode ends
localparam int PrbsLeaveRows = 3;
localparam int PrbsBurstPairs = 6;
localparam int PrbsErrorEvents = 16;
// an I2C read captures its value between these crossings around the one the master reports
localparam int ReadCaptureBefore = 4;
localparam int ReadCaptureAfter = 48;

int prbs_links[PrbsLinkCount] = '{2, PrbsErrorLinkA, 9, PrbsErrorLinkB};

function automatic longint crossing_time(input longint w);
  return t_now_crossing + (w - w_now) * CrossingPs;
endfunction

function automatic logic [15:0] prbs_mask();
  logic [15:0] mask = '0;
  foreach (prbs_links[i]) mask[prbs_links[i]] = 1'b1;
  return mask;
endfunction

// a read of one register, with the crossings in which its value may have been captured
task automatic rd_window(input logic [7:0] addr, output logic [31:0] value, output longint lo,
                         output longint hi);
  logic [31:0] d[];
  bit ok;
  longint cap;
  u_i2c.reg_read(addr, 1, d, ok, cap);
  check(ok, $sformatf("I2C read of register %02x acknowledged", addr));
  value = ok ? d[0] : 32'hDEAD_BEEF;
  lo = cap - ReadCaptureBefore;
  hi = cap + ReadCaptureAfter;
endtask

task automatic prbs_check_counter(input int index, input string when);
  logic [31:0] v;
  longint lo, hi;
  wr(RegCounterSelect, 32'(index), 1'b0);
  rd_window(RegCounterData, v, lo, hi);
  check(sm_prbs_read_ok(PrbsWhatCounter, index, v[15:0], lo, hi) != 0, $sformatf(
        "counter %0d reads %0d %s, model %0d",
        index,
        v[15:0],
        when,
        sm_prbs_value(
            PrbsWhatCounter, index, hi
        )
        ));
endtask

task automatic prbs_check_status(input string when);
  logic [31:0] v;
  longint lo, hi;
  rd_window(RegPrbsStatus, v, lo, hi);
  check(v[31:16] == 16'h0 && sm_prbs_read_ok(PrbsWhatStatus, 0, v[15:0], lo, hi) != 0, $sformatf(
        "PRBS_STATUS %08x %s, model %04x", v, when, sm_prbs_value(PrbsWhatStatus, 0, hi)));
  rd_window(RegAlarm, v, lo, hi);
  check(sm_prbs_read_ok(PrbsWhatAlarm, 0, 32'(v[AlarmPrbs]), lo, hi) != 0, $sformatf(
        "ALARM %05x %s, model PRBS bit %0d", v, when, sm_prbs_value(PrbsWhatAlarm, 0, hi)));
endtask

// status, alarm bit 16, both counters of the error links and of one clean link (or of every link),
// and the two monitor events
task automatic prbs_check_all(input string when, input bit every_link);
  prbs_check_status(when);
  foreach (prbs_links[i]) begin
    if (!every_link && i != 0 && prbs_links[i] != PrbsErrorLinkA && prbs_links[i] != PrbsErrorLinkB)
      continue;
    prbs_check_counter(CounterBasePrbsError + prbs_links[i], when);
    prbs_check_counter(CounterBasePrbsLockLoss + prbs_links[i], when);
  end
  prbs_check_counter(CounterBaseMonitor + MonPrbsError, when);
  prbs_check_counter(CounterBaseMonitor + MonPrbsLockLoss, when);
endtask

// The links send stubs for a few crossings of PRBS mode and then the sequence, so the receiver
// never sees the sequence while it still checks order markers.
task automatic prbs_enter(input logic [15:0] mask);
  fork
    begin
      longint s;
      @(u_i2c.write_sampled);
      s = u_i2c.write_sampled_w + 1;
      for (int n = 0; n < NumLinks; n++)
      if (mask[n]) begin
        link_prbs_until_ps[n] = 64'h7FFF_FFFF_FFFF_FFFF;
        link_prbs_from_ps[n]  = sm_prbs_pin_boundary(n, crossing_time(s + PrbsEnterRows));
      end
      $display("[tb] PRBS mode on links %04x from crossing %0d", mask, s);
    end
  join_none
  wr(RegPrbsEnable, 32'(mask));
endtask

// The sequence goes on until the checker has stopped, and stubs return before the receiver
// could see four crossings of wrong order markers.
task automatic prbs_leave(input logic [15:0] mask);
  fork
    begin
      longint s;
      @(u_i2c.write_sampled);
      s = u_i2c.write_sampled_w + 1;
      for (int n = 0; n < NumLinks; n++)
      if (mask[n])
        link_prbs_until_ps[n] = sm_prbs_pin_boundary(n, crossing_time(s + PrbsLeaveRows));
      $display("[tb] PRBS mode off on links %04x from crossing %0d", mask, s);
    end
  join_none
  wr(RegPrbsEnable, 32'h0);
endtask

task automatic test_prbs();
  int unsigned rng;
  int unsigned seed;
  logic [31:0] v;
  logic [15:0] mask;
  longint start, frag0, exact0;
  int link;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  rng  = seed * 32'h6A09_E667 + 32'hBB67_AE85;
  mask = prbs_mask();
  bring_up();
  wait_x(sm_active(ActDepth) + 16);
  wr(RegCommand, 32'(1 << CmdBitClearCounters));
  wr(RegAlarm, 32'h3_FFFF);
  tready_low_pct = 10;
  accept_ppm = 20000;
  frag0 = smd_stat(StatFragments);
  exact0 = smd_stat(StatFragmentsExact);

  // four links in PRBS mode, the other twelve in traffic
  prbs_enter(mask);
  wait_x(200);
  rd(RegLinkMasked, v);
  check(v[15:0] == mask, $sformatf("LINK_MASKED %04x in PRBS mode, expected %04x", v[15:0], mask));
  prbs_check_status("once locked");
  foreach (prbs_links[i])
    check(sm_prbs_stat(prbs_links[i], PrbsStatLocks) == 1, $sformatf(
          "link %0d locked once in the model", prbs_links[i]));

  // bit errors, words with error propagation and bursts that lose the lock, on two links, far
  // enough apart that each checker relocks in between
  for (int i = 0; i < PrbsErrorEvents; i++) begin
    wait_x(60 + longint'(xorshift(rng) % 60));
    link = i % 2 ? PrbsErrorLinkA : PrbsErrorLinkB;
    if (i == 4 || i == 11) link_prbs_flips[link] = PrbsBurstPairs;
    else if (i % 5 == 3) link_prbs_status_errors[link] = 1;
    else link_prbs_flips[link] = 1 + int'(xorshift(rng) % 2);
  end
  wait_x(100);
  foreach (prbs_links[i])
    $display(
        "[tb] PRBS link %2d: %0d pairs sent, model counted %0d errored pairs and %0d lock losses",
        prbs_links[i],
        link_prbs_pairs[prbs_links[i]],
        sm_prbs_stat(
            prbs_links[i], PrbsStatCounted
        ),
        sm_prbs_stat(
            prbs_links[i], PrbsStatLosses
        )
    );
  check(sm_prbs_stat(PrbsErrorLinkA, PrbsStatLosses) > 0 && sm_prbs_stat(
        PrbsErrorLinkB, PrbsStatLosses) > 0, "a lock loss on each error link");
  prbs_check_all("after the errors", 1'b0);
  rd(RegLinkMasked, v);
  check(v[15:0] == mask, $sformatf("LINK_MASKED %04x after the errors, expected %04x", v[15:0], mask
        ));
  check(smd_stat(StatFragmentsExact) - exact0 > 100, $sformatf(
        "%0d of %0d fragments in PRBS mode compared word for word",
        smd_stat(
            StatFragmentsExact
        ) - exact0,
        smd_stat(
            StatFragments
        ) - frag0
        ));

  // normal traffic again: every link readmitted by the search
  prbs_leave(mask);
  start = w_now;
  wait_x(sm_active(ActOrbit));
  do begin
    wait_x(1000);
    rd(RegLinkMasked, v);
  end while (v[15:0] != 16'h0 && w_now - start < 2 * sm_active(
      ActOrbit
  ) + 2000);
  check(v[15:0] == 16'h0, $sformatf(
        "LINK_MASKED %04x %0d crossings after PRBS mode", v[15:0], w_now - start));
  $display("[tb] links readmitted within %0d crossings of leaving PRBS mode", w_now - start);
  prbs_check_status("after PRBS mode");
  prbs_check_counter(CounterBasePrbsError + PrbsErrorLinkA, "after PRBS mode");
  prbs_check_counter(CounterBasePrbsLockLoss + PrbsErrorLinkB, "after PRBS mode");
  exact0 = smd_stat(StatFragmentsExact);
  wait_x(2000);
  foreach (prbs_links[i])
    check(sm_link_state(prbs_links[i]) == LsAligned, $sformatf(
          "link %0d shown again in the frames", prbs_links[i]));
  accept_ppm = 0;
  drain();
  check(smd_stat(StatFragmentsExact) - exact0 > 20, $sformatf(
        "%0d fragments after readmission compared word for word",
        smd_stat(
            StatFragmentsExact
        ) - exact0
        ));
endtask
