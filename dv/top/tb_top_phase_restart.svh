// receive clock phase moved on running links, each link then restarted without a re-phase or core reset

localparam int PhaseSteps = 5;
localparam int PhaseChains = 6;
localparam int PhaseJitterPs = 20;
localparam int PhaseLosCrossings = 120;
localparam int PhaseResetCycles = 40;
localparam int PhaseTraffic = 400;
// the budget puts every read point a cycle after the early phase, so no link is under five cycles
localparam real PhaseLeastCrossings = 2.5;
// latency in picoseconds at the core edge that ends a crossing's frame budget, and at the edge
// between, so that a target is the distance of the sampling edge before one of them
localparam longint PhaseRowEdgePs = 7 * CorePeriodPs;
localparam longint PhaseMidEdgePs = 6 * CorePeriodPs;

// targets per chain and step, as latency from the nominal sampling edge; a row of targets walks one
// link across a core edge with jitter and on from there
localparam longint PhaseTargets[PhaseChains][PhaseSteps] = '{
    '{
        PhaseRowEdgePs - 100,
        PhaseRowEdgePs + 10,
        PhaseRowEdgePs + 6250,
        PhaseRowEdgePs + 11500,
        PhaseRowEdgePs - 3000
    },
    '{
        PhaseRowEdgePs - 100,
        PhaseRowEdgePs,
        PhaseRowEdgePs + 4000,
        PhaseRowEdgePs + 9000,
        PhaseRowEdgePs - 100
    },
    '{
        PhaseRowEdgePs + 10,
        PhaseRowEdgePs - 100,
        PhaseRowEdgePs - 6000,
        PhaseRowEdgePs + 10,
        PhaseRowEdgePs - 60
    },
    '{
        PhaseRowEdgePs + 10,
        PhaseRowEdgePs - 10,
        PhaseRowEdgePs + 20,
        PhaseRowEdgePs - 20,
        PhaseRowEdgePs + 5
    },
    '{
        PhaseMidEdgePs - 100,
        PhaseMidEdgePs + 10,
        PhaseMidEdgePs + 6000,
        PhaseMidEdgePs - 60,
        PhaseMidEdgePs + 20
    },
    '{
        PhaseRowEdgePs - 300,
        PhaseRowEdgePs + 30,
        PhaseRowEdgePs + 8000,
        PhaseRowEdgePs + 12000,
        PhaseMidEdgePs + 10
    }
};

int phase_over = 0;
int phase_under = 0;
real phase_worst = 0.0;
real phase_least = 1e9;

// moves the rx clock of link n later by shift_ps, in two stretches when it is a core period or more
task automatic phase_shift(input int n, input longint shift_ps);
  longint part;
  int parts;
  parts = shift_ps >= CorePeriodPs ? 2 : 1;
  for (int i = 0; i < parts; i++) begin
    part = i == 0 ? shift_ps / parts : shift_ps - shift_ps / parts;
    if (part == 0) continue;
    set_phase(n, (phase_set[n] + part) % CorePeriodPs, PhaseJitterPs);
    while (link_phase_ps[n] >= 0) @(negedge rx_clk[n]);
  end
endtask

// loss of lock on the moved links, an rx reset while their clocks move, and readmission by the
// normal search with the reference of the latest link kept
task automatic phase_restart(input longint shift_ps[NumLinks]);
  logic [31:0] d[];
  logic [31:0] v;
  bit ok;
  longint cap;
  logic [NumLinks-1:0] moved;
  moved = '0;
  for (int n = 0; n < NumLinks; n++) begin
    if (shift_ps[n] < 0) continue;
    moved[n] = 1'b1;
    link_los[n] = PhaseLosCrossings;
  end
  wait_x(10);
  for (int n = 0; n < NumLinks; n++) begin
    if (!moved[n]) continue;
    @(negedge rx_clk[n]);
    rx_rst_n[n] = 1'b0;
    sm_link_restart(n, $time + PhaseResetCycles * CorePeriodPs);
  end
  for (int n = 0; n < NumLinks; n++) if (moved[n]) phase_shift(n, shift_ps[n]);
  repeat (PhaseResetCycles + 2) @(negedge clk_core);
  for (int n = 0; n < NumLinks; n++) begin
    if (!moved[n]) continue;
    @(negedge rx_clk[n]);
    rx_rst_n[n] = 1'b1;
  end
  $display("[tb] links %04x restarted with new rx clock phases, crossing %0d", moved, w_now);
  wait_x(PhaseLosCrossings + 2 * sm_active(ActOrbit) + 300);

  u_i2c.reg_read(RegLinkMasked, 2, d, ok, cap);
  check(
      ok && d[0][15:0] == 16'h0, $sformatf(
      "LINK_MASKED %04x after the restart, every moved link readmitted", ok ? d[0][15:0] : 16'hFFFF
      ));
  check(ok && d[1][15:0] == 16'h0, $sformatf(
        "LINK_OUT_OF_RANGE %04x after the restart", ok ? d[1][15:0] : 16'hFFFF));
  rd(RegLinkStatusBase + LatestLink, v);
  check(v[9:8] == 2'd1 && v[6:0] == last_status[LatestLink][6:0], $sformatf(
        "latest link %0d kept with LINK_STATUS %08x", LatestLink, v));

  // a realign-all restarts no FIFO, so the read points stay; it hands the new delays to the model
  accept_ppm = 0;
  drain();
  realign_all();
endtask

// latency of every link, with the amount over the bound and what a fresh read point would give
task automatic phase_measure(input string label, output real lat[NumLinks]);
  real mn[NumLinks], mx[NumLinks];
  check(sm_active(ActRefGuard) == 0 && sm_active(ActOffset) == 0, "guard and offset at 0");
  wait_x(sm_active(ActDepth) + 16);
  sm_latency_reset();
  accept_ppm = 25000;
  tready_low_pct = 10;
  wait_x(PhaseTraffic);
  accept_ppm = 0;
  latency_report(label, 1'b1, LatencyLimit, mn, mx);
  for (int n = 0; n < NumLinks; n++) begin
    lat[n] = mx[n];
    if (mx[n] > LatencyLimit + 1e-9) begin
      phase_over++;
      $display("[tb] %s link %2d: %.0f ps over the bound, a fresh read point gives %.4f crossings",
               label, n, (mx[n] - LatencyLimit) * CrossingPs, mx[n] - 1.0);
    end
    // the sampling edge of the early pointer samples lies up to the jitter before the nominal one
    if (mx[n] > 0 && mx[n] < PhaseLeastCrossings - real'(PhaseJitterPs) / CrossingPs - 1e-9) begin
      phase_under++;
      $display("[tb] %s link %2d: %.0f ps under the budget, no cycle of margin for a late sample",
               label, n, (PhaseLeastCrossings - mx[n]) * CrossingPs);
    end
    if (mx[n] > phase_worst) phase_worst = mx[n];
    if (mx[n] > 0 && mx[n] < phase_least) phase_least = mx[n];
  end
endtask

task automatic test_phase_restart();
  real lat[NumLinks];
  longint shift_ps[NumLinks];
  longint target, now_ps;
  int unsigned state;
  int unsigned seed;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  state = seed * 32'h6C07_8965 + 32'h2F6B_1D43;
  quality_mode = 1;
  link_offset[LatestLink] = LatestOffset;
  set_phase(LatestLink, CorePeriodPs / 2, 0);
  for (int n = 0; n < NumLinks; n++) begin
    if (n == LatestLink) continue;
    // room for a crossing of drift per step before the latest link
    link_offset[n] = int'(xorshift(state) % 30);
    set_phase(n, 1000 + longint'(xorshift(state) % (CorePeriodPs - 2000)), PhaseJitterPs);
  end
  bring_up_short_orbit();
  phase_measure("start", lat);

  for (int step = 0; step < PhaseSteps; step++) begin
    for (int n = 0; n < NumLinks; n++) begin
      shift_ps[n] = -1;
      if (n == LatestLink || lat[n] < 0) continue;
      target = PhaseTargets[n%PhaseChains][step] + longint'(n / PhaseChains);
      now_ps = longint'(lat[n] * CrossingPs + 0.5);
      // a later clock edge shortens the latency while the link keeps its rows
      shift_ps[n] = ((now_ps - target) % CrossingPs + CrossingPs) % CrossingPs;
      $display("[tb] step %0d link %2d: latency %0d ps, target %0d ps, clock %0d ps later", step,
               n, now_ps, target, shift_ps[n]);
    end
    phase_restart(shift_ps);
    phase_measure($sformatf("step %0d", step), lat);
  end
  latency_summary();
  $display(
      "[tb] %0d link steps over the bound, %0d under the budget, latency %.4f to %.4f crossings",
      phase_over, phase_under, phase_least, phase_worst);
  check(phase_over == 0, $sformatf("%0d link steps over %.1f crossings", phase_over, LatencyLimit));
  check(phase_under == 0, $sformatf(
        "%0d link steps under %.1f crossings", phase_under, PhaseLeastCrossings));
endtask
