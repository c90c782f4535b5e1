// register writes sampled around a stretched crossing

localparam int StretchLink = 0;
localparam longint CyclePs = CorePeriodPs;
localparam int MisplacedRun = 4;
// the stretched crossing starts this many cycles after the last strobe on the old phase
localparam int StretchFirstCycle = 2 * MisplacedRun;
localparam int StretchCycles = 3;
localparam int CalibrationLead = 4;
localparam int Calibrations = 4;
// The model names a core cycle by the edge that ends it, and phase 0 of a crossing ends at the
// edge that samples its strobe, so the cycle that samples a data bit is named by the edge that
// takes the bit.
localparam int SampleEndCycles = int'(I2cSampleEdges);

// An inout argument of a task that forks can be read stale in Verilator 5.052, so the generator
// is kept in the module instead of being passed along
int unsigned stretch_rng;
bit trace_edges = 0;
longint strobe_edges[$];
longint trig_edges[$];

always @(posedge clk_core) if (trace_edges && fcmd_strobe) strobe_edges.push_back($time);
always @(negedge clk_core)
  if (trace_edges && rst_core_n && trig_strobe)
    trig_edges.push_back($time - 6250);

function automatic bit edge_in(input longint edges[$], input longint when_ps);
  foreach (edges[i]) if (edges[i] == when_ps) return 1'b1;
  return 1'b0;
endfunction

// the core edge that samples the next strobe, and the crossing it starts
task automatic next_strobe_edge(output longint strobe_at, output longint w);
  do @(posedge clk_core); while (!fcmd_strobe);
  strobe_at = $time;
  w = w_now;
  #1;
endtask

task automatic until_edge(input longint when_ps);
  while ($time < when_ps) @(posedge clk_core);
  #1;
endtask

// the one row since the last look in which the pattern link was shown, -1 if none or several
function automatic longint pattern_row(input longint seen_before);
  longint last;
  last = u_monitor.last_row_seen[StretchLink];
  if (last <= seen_before || u_monitor.run_start[StretchLink] != last) return -1;
  return last;
endfunction

// A held pattern start whose SCL rise is first seen lead cycles after a strobe edge in ordinary
// crossings, checked against the crossing that the specified sampling latency gives
task automatic calibration_write(input int lead);
  bit ok;
  longint strobe_at, w, sample, expected, seen, row;
  fork
    u_i2c.reg_write(RegCommand, 32'(1 << CmdBitPatternStart), ok, 1'b0, 1'b1);
    begin
      seen = u_monitor.last_row_seen[StretchLink];
      wait (u_i2c.parked);
      wait_x(20 + longint'((xorshift(stretch_rng) >> 16) % 8));
      next_strobe_edge(strobe_at, w);
      sample = strobe_at + longint'(lead + SampleEndCycles) * CyclePs;
      u_i2c.release_at = sample - longint'(SampleEndCycles) * CyclePs - CyclePs / 2;
      sm_reg_write_sampled(RegCommand, 32'(1 << CmdBitPatternStart), sample);
    end
  join
  expected = w + longint'((lead + SampleEndCycles) / 2) + 1;
  check(ok, "held pattern start acknowledged");
  check(
      sm_sampled_write_crossing() == expected, $sformatf(
      "model takes the start for crossing %0d, expected %0d", sm_sampled_write_crossing(), expected
      ));
  wait_x(30);
  row = pattern_row(seen);
  check(row == expected + 2, $sformatf(
        "SCL first seen %0d cycles after the strobe of crossing %0d: pattern row %0d, expected %0d",
        lead,
        w,
        row,
        expected + 2
        ));
  $display(
      "[tb] SCL first seen %0d cycles after the strobe of crossing %0d: start expected in %0d, took effect in %0d",
      lead, w, expected, row < 0 ? row : row - 2);
endtask

// A held pattern start whose last data bit is sampled offset cycles into the crossing that the
// next re-phase stretches. Offsets -1 and StretchCycles fall in the crossings on either side.
task automatic stretched_write(input int offset);
  bit ok;
  longint strobe_at, w, e0, w0, sample, took, seen, row, g;
  int k, gaps;
  longint lead_cycles;
  bit in_stretch;
  strobe_edges.delete();
  trig_edges.delete();
  trace_edges = 1;
  fork
    u_i2c.reg_write(RegCommand, 32'(1 << CmdBitPatternStart), ok, 1'b0, 1'b1);
    begin
      seen = u_monitor.last_row_seen[StretchLink];
      wait (u_i2c.parked);
      wait_x(20 + longint'((xorshift(stretch_rng) >> 16) % 8));
      next_strobe_edge(strobe_at, w);
      lead_cycles = longint'(StretchFirstCycle + offset - SampleEndCycles);
      k = 1;
      while (strobe_at + (2 * k + lead_cycles) * CyclePs - CyclePs / 2 <= $time + CyclePs) k++;
      w0 = w + k;
      e0 = strobe_at + 2 * k * CyclePs;
      sample = e0 + longint'(StretchFirstCycle + offset) * CyclePs;
      u_i2c.release_at = sample - longint'(SampleEndCycles) * CyclePs - CyclePs / 2;
      sm_frame_relax(w0, w0 + 5);
      until_edge(e0);
      check(w_now == w0, $sformatf("strobe edge of crossing %0d reached in crossing %0d", w0, w_now
            ));
      strobe_shift = 1;
      // the model must hear of the write before the crossing it takes effect in
      until_edge(sample);
      sm_reg_write_sampled(RegCommand, 32'(1 << CmdBitPatternStart), sample);
    end
  join
  took = sm_sampled_write_crossing();
  check(ok, "held pattern start acknowledged");
  wait_x(12);
  trace_edges = 0;
  check(u_i2c.last_rise_ps == sample - longint'(SampleEndCycles) * CyclePs - CyclePs / 2, $sformatf(
        "SCL rose at %0d ps, planned %0d ps",
        u_i2c.last_rise_ps,
        sample - longint'(SampleEndCycles) * CyclePs - CyclePs / 2
        ));

  // strobes one cycle later from crossing w0 + 1 on
  for (int i = -1; i <= 7; i++) begin
    longint expected;
    expected = e0 + longint'(i <= 0 ? 2 * i : 2 * i + 1) * CyclePs;
    check(edge_in(strobe_edges, expected), $sformatf("strobe sampled at %0d ps", expected));
  end
  check(strobe_edges.size() >= 9 && strobe_edges[0] <= e0 - 2 * CyclePs, $sformatf(
        "%0d strobes traced from %0d ps", strobe_edges.size(), e0 - 2 * CyclePs));

  // frames in phase 1 of every crossing, as the model keeps the phase
  gaps = 0;
  g = -1;
  for (longint v = w0 - 1; v <= w0 + 7; v++) begin
    longint expected;
    expected = sm_phase_edge(v);
    check(
        expected > 0 && edge_in(trig_edges, expected), $sformatf(
        "frame presented in the phase-1 cycle of crossing %0d (phase 0 ends at %0d ps)", v, expected
        ));
  end
  for (int i = 1; i < trig_edges.size(); i++) begin
    if (trig_edges[i] < e0 - 2 * CyclePs || trig_edges[i] > e0 + 16 * CyclePs) continue;
    if (trig_edges[i] - trig_edges[i-1] == StretchCycles * CyclePs) begin
      gaps++;
      g = trig_edges[i-1];
    end else begin
      check(trig_edges[i] - trig_edges[i-1] == 2 * CyclePs, $sformatf(
            "frames %0d ps apart at %0d ps", trig_edges[i] - trig_edges[i-1], trig_edges[i]));
    end
  end
  check(gaps == 1 && sm_phase_cycles(w0 + 4) == StretchCycles, $sformatf(
        "%0d stretched crossings seen in the frames, model stretches crossing %0d to %0d cycles",
        gaps,
        w0 + 4,
        sm_phase_cycles(
            w0 + 4
        )
        ));

  // sampling cycle against the stretched crossing seen in the frames
  in_stretch = offset >= 0 && offset < StretchCycles;
  check(gaps == 1 && (sample >= g && sample < g + StretchCycles * CyclePs) == in_stretch, $sformatf(
        "last data bit sampled at %0d ps, %0s the stretched crossing from %0d ps",
        sample,
        in_stretch ? "inside" : "outside",
        g
        ));
  check(took == w0 + 5 + (offset >= StretchCycles) - (offset < 0), $sformatf(
        "start sampled %0d cycles into the stretched crossing %0d taken for crossing %0d",
        offset,
        w0 + 4,
        took
        ));
  $display(
      "[tb] re-phase after crossing %0d: last data bit sampled at cycle %0d of stretched crossing %0d, start in crossing %0d",
      w0, offset, w0 + 4, took);

  wait_x(20);
  row = pattern_row(seen);
  check(row == took + 2, $sformatf("pattern row %0d, expected %0d", row, took + 2));
endtask

task automatic test_rephase_write();
  int unsigned seed;
  logic [31:0] word;
  logic [31:0] v;
  int rephases;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  stretch_rng = seed * 32'h6C07_8965 + 32'h0019_660D;
  power_up();
  wait_x(16);

  // one row of link 0 from the pattern, every link masked otherwise
  wr(RegLinkEnable, 32'h0);
  wr(RegPatternEnable, 32'(1 << StretchLink));
  wr(RegPatternAddr, 32'(StretchLink << 8));
  word = xorshift(stretch_rng);
  word[27:23] = 5'b1_1111;
  wr(RegPatternData, word);
  wait_x(40);

  for (int lead = CalibrationLead; lead < CalibrationLead + Calibrations; lead++)
    calibration_write(lead);

  rephases = 0;
  for (int offset = -1; offset <= StretchCycles; offset++) begin
    stretched_write(offset);
    rephases++;
    wait_x(40);
  end

  rd_counter(CounterBaseMonitor + MonStrobeMisplaced, v);
  check(v[15:0] == 16'(MisplacedRun * rephases), $sformatf(
        "misplaced strobe count %0d, expected %0d", v[15:0], MisplacedRun * rephases));
  rd_counter(CounterBaseMonitor + MonRephase, v);
  check(v[15:0] == 16'(rephases), $sformatf("re-phase count %0d, expected %0d", v[15:0], rephases));
  check(smp_stat(PatStatStarts) == Calibrations + rephases && smp_stat(PatStatUnwritten) == 0,
        $sformatf("model played %0d starts", smp_stat(PatStatStarts)));
endtask
