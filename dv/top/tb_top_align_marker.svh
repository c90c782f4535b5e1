localparam int MarkerLink = 6;
localparam int MarkerLatestOffset = 40;
localparam int MarkerDelay = 16;
localparam int MarkerErrorCrossing = 20;
localparam int MarkerErrorWords = 80;
localparam int MarkerNearFlip = 4;
localparam int MarkerFarFlip = -100;
localparam int MarkerLateFlip = 100;
localparam int MarkerAcceptPpm = 20000;
localparam int MarkerRxResetCycles = 64;
localparam int MarkerResyncStep = 2000;
localparam int MarkerResyncs = 4;
localparam int MarkerAcceptStep = 41;
// The receiver's own start, at most 32 entries, comes before its clean data.
localparam int MarkerRxStart = 64;
// A register read captures about 1,100 crossings after it is started.
localparam int MarkerReadLead = 1000;

// core crossing in which link n sends the stub of sequence seq
function automatic longint marker_send_crossing(input int n, input longint seq);
  return w_now + (seq - link_seq[n]);
endfunction

// LINK_STATUS of the marker link read just after the crossing by which it must be back
task automatic marker_status_by(input string label, input longint deadline,
                                input logic [31:0] status0);
  logic [31:0] d[];
  bit ok;
  longint cap;
  wait_until(deadline - MarkerReadLead);
  u_i2c.reg_read(RegLinkStatusBase + 8'(MarkerLink), 1, d, ok, cap);
  check(ok && cap >= deadline && cap < deadline + MarkerReadLead, $sformatf(
        "%s: LINK_STATUS captured in crossing %0d, readmission due by %0d", label, cap, deadline));
  check(ok && d[0][9:8] == 2'd1 && int'(d[0][6:0]) == MarkerDelay && d[0][23:12] == status0[23:12],
        $sformatf(
        "%s: link %0d LINK_STATUS %08x, expected back with delay %0d as %08x",
        label,
        MarkerLink,
        ok ? d[0] : 32'hFFFF_FFFF,
        MarkerDelay,
        status0
        ));
endtask

// the link back, not found out of range and readmitted once since the counters were cleared
task automatic marker_counts(input string label, input longint found0);
  logic [31:0] d[];
  logic [31:0] v;
  bit ok;
  longint cap;
  u_i2c.reg_read(RegLinkMasked, 2, d, ok, cap);
  check(ok && d[0][15:0] == 16'h0 && d[1][15:0] == 16'h0, $sformatf(
        "%s: LINK_MASKED %04x, LINK_OUT_OF_RANGE %04x",
        label,
        ok ? d[0][15:0] : 16'hFFFF,
        ok ? d[1][15:0] : 16'hFFFF
        ));
  rd_counter(CounterBaseMonitor + MonOutOfRange, v);
  check(v[15:0] == 0, $sformatf(
        "%s: %0d links found out of range (monitor event 31)", label, v[15:0]));
  rd_counter(CounterBaseAlign + AlignCountersPerLink * MarkerLink + AlignCntReadmit, v);
  check(v[15:0] == 1, $sformatf(
        "%s: link %0d readmission count %0d, expected 1", label, MarkerLink, v[15:0]));
  check(smd_stat(StatOutOfRange) == found0, "the model found no link out of range");
  check(
      sm_link_state(MarkerLink) == LsAligned, $sformatf(
      "%s: the model readmitted link %0d (state %0d)", label, MarkerLink, sm_link_state(MarkerLink)
      ));
endtask

// Error propagation from two words after the first word of the link's crossing 20 takes its lock,
// and the stub flip crossings after the first marker of its search, or before it when flip is
// negative, carries a corrupted marker. Either comes before its clean run reaches one orbit. A marker
// after the real one leaves the readmission at the crossing after the real one's repeat, whose first
// row is the one after it.
task automatic marker_round(input string label, input int flip, input logic [31:0] status0);
  longint seq20, flipped, found0, sent, repeat_row, shown;
  int orbit;
  orbit  = sm_active(ActOrbit);
  found0 = smd_stat(StatOutOfRange);
  wr(RegCommand, 32'(1 << CmdBitClearCounters));
  while (link_k[MarkerLink] < 2 || link_k[MarkerLink] > MarkerErrorCrossing - 8)
    @(negedge clk_core);
  seq20 = link_seq[MarkerLink] + longint'(MarkerErrorCrossing - link_k[MarkerLink]);
  flipped = seq20 - MarkerErrorCrossing + orbit + flip;
  link_errprop_from[MarkerLink] = 2 * seq20 + 2;
  link_errprop_words[MarkerLink] = MarkerErrorWords;
  link_marker_flip_seq[MarkerLink] = flipped;
  $display("[tb] %s: link %0d errors from crossing %0d, corrupted marker sent in crossing %0d",
           label, MarkerLink, marker_send_crossing(MarkerLink, seq20), marker_send_crossing(
           MarkerLink, flipped));
  sent = marker_send_crossing(MarkerLink, seq20 - MarkerErrorCrossing + 2 * orbit);
  marker_status_by(label, marker_send_crossing(MarkerLink, flipped + 1) + 2 * orbit, status0);
  if (flip > 0) begin
    repeat_row = marker_row(sent, MarkerDelay);
    shown = u_monitor.first_row_after(MarkerLink, sent - orbit);
    check(repeat_row >= 0 && shown == repeat_row - MarkerDelay + 2, $sformatf(
          "%s: link %0d first shown again in row %0d, expected %0d (marker entered in %0d)",
          label,
          MarkerLink,
          shown,
          repeat_row - MarkerDelay + 2,
          repeat_row - MarkerDelay
          ));
  end
  marker_counts(label, found0);
endtask

// A receive reset of the link, then Resyncs while it searches, none with an accept.
task automatic marker_resyncs(input logic [31:0] status0);
  longint released, last, found0;
  int orbit;
  orbit  = sm_active(ActOrbit);
  found0 = smd_stat(StatOutOfRange);
  wr(RegCommand, 32'(1 << CmdBitClearCounters));
  accept_ppm = 0;
  @(negedge rx_clk[MarkerLink]);
  rx_rst_n[MarkerLink] = 1'b0;
  sm_link_restart(MarkerLink, $time + MarkerRxResetCycles * CorePeriodPs);
  repeat (MarkerRxResetCycles) @(negedge rx_clk[MarkerLink]);
  rx_rst_n[MarkerLink] = 1'b1;
  released = w_now;

  // scheduled accepts, each replaced by the Resync it meets
  last = released + (MarkerResyncs + 1) * MarkerResyncStep;
  for (longint w = released + 20; w < last; w += MarkerAcceptStep) at(w, 1, CmdIdleCode);
  for (int i = 1; i <= MarkerResyncs; i++) at(released + i * MarkerResyncStep, 0, CmdResyncCode);
  $display(
      "[tb] resyncs: link %0d receive reset released in crossing %0d, Resyncs every %0d crossings",
      MarkerLink, released, MarkerResyncStep);

  marker_status_by("resyncs", released + MarkerRxStart + 2 * orbit, status0);
  wait_until(released + MarkerResyncs * MarkerResyncStep + 200);
  marker_counts("resyncs", found0);
endtask

task automatic test_align_marker();
  logic [31:0] status0;
  // one phase for every link, so the arrivals are spread by the offsets alone
  for (int n = 0; n < NumLinks; n++) set_phase(n, CorePeriodPs / 4, 0);
  link_offset[0] = MarkerLatestOffset;
  link_offset[MarkerLink] = MarkerLatestOffset - MarkerDelay;
  bring_up();
  status0 = last_status[MarkerLink];
  check(status0[9:8] == 2'd1 && int'(status0[6:0]) == MarkerDelay, $sformatf(
        "link %0d aligned with delay %0d (LINK_STATUS %08x)", MarkerLink, MarkerDelay, status0));
  wait_x(sm_active(ActDepth) + 16);
  tready_low_pct = 10;
  accept_ppm = MarkerAcceptPpm;
  // the link takes a slot in every row it is in, so its first row is seen
  link_force_best[MarkerLink] = 1'b1;
  marker_round("near", MarkerNearFlip, status0);
  accept_ppm = MarkerAcceptPpm;
  marker_round("far", MarkerFarFlip, status0);
  accept_ppm = MarkerAcceptPpm;
  marker_round("late", MarkerLateFlip, status0);
  link_force_best[MarkerLink] = 1'b0;
  marker_resyncs(status0);
  accept_ppm = MarkerAcceptPpm;
  wait_x(1000);
endtask
