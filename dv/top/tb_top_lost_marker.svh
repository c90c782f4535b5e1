localparam int LostRounds = 4;
localparam int LostLatestLink = 0;
localparam int LostLatestOffset = 60;
localparam int LostLinks[LostRounds] = '{3, 9, 12, 0};
localparam int LostDelays[LostRounds] = '{55, 30, 12, 0};
// transmitter crossing of the second corrupted word, 8 or 4 crossings before the next marker
localparam int LostFakeCrossings[LostRounds] = '{3556, 3560, 3556, 3560};
localparam int LostErrorCrossing = 20;
localparam int LostErrorWords = 80;
localparam int LostAcceptPpm = 20000;
// a register read captures about 1,100 crossings after it starts
localparam int LostReadLead = 1000;
localparam int LostReadSpan = 1500;

// first row from a watched row on in which each link is shown in the trigger frame
longint shown_from = -1;
longint shown_first[NumLinks] = '{default: -1};

always @(negedge clk_core)
  if (rst_core_n && trig_strobe && shown_from >= 0)
    for (int i = 0; i < 4; i++)
      if (trig_frame[37*i+36]) begin
        int link;
        link = int'(trig_frame[37*i+32+:4]);
        if (w_now - 1 >= shown_from && shown_first[link] < 0) shown_first[link] = w_now - 1;
      end

function automatic void watch_rows(input longint from);
  shown_from = from;
  for (int n = 0; n < NumLinks; n++) shown_first[n] = -1;
endfunction

// one register read whose capture must fall in first..last
task automatic read_between(input string label, input logic [7:0] addr, input longint first,
                            input longint last, output logic [31:0] value);
  logic [31:0] d[];
  bit ok;
  longint cap;
  wait_until(first - LostReadLead);
  u_i2c.reg_read(addr, 1, d, ok, cap);
  check(
      ok && cap >= first && cap <= last, $sformatf(
      "%s: register %02x captured in crossing %0d, wanted %0d to %0d", label, addr, cap, first, last
      ));
  value = ok ? d[0] : 32'hFFFF_FFFF;
endtask

// the row in which the marker sent in crossing sent leaves the delay line of an aligned link
function automatic longint marker_row(input longint sent, input int delay);
  longint row;
  row = -1;
  for (longint w = sent + delay + 6; w >= sent + delay; w--) begin
    if (sm_aligned_crossing(w) == 0) row = w;
  end
  return row;
endfunction

task automatic lost_round(input int round, input logic [31:0] status0);
  int link, delay, orbit;
  longint seq20, seq_zero, seq_fake, seq_next, seq_confirm;
  longint sent20, sent_zero, sent_fake, sent_next, sent_confirm;
  longint zero_row, confirm, deadline;
  logic [31:0] v;
  link  = LostLinks[round];
  delay = LostDelays[round];
  orbit = sm_active(ActOrbit);
  wr(RegCommand, 32'(1 << CmdBitClearCounters));

  // error propagation from two words after the first word of crossing 20
  while (link_k[link] < 2 || link_k[link] > LostErrorCrossing - 8) @(negedge clk_core);
  seq20 = link_seq[link] + longint'(LostErrorCrossing - link_k[link]);
  seq_zero = seq20 - LostErrorCrossing + orbit;
  seq_fake = seq_zero + LostFakeCrossings[round];
  seq_next = seq_zero + orbit;
  seq_confirm = seq_next + orbit;
  link_errprop_from[link] = 2 * seq20 + 2;
  link_errprop_words[link] = LostErrorWords;
  link_marker_flip_seq[link] = seq_zero;
  sent20 = marker_send_crossing(link, seq20);
  sent_zero = marker_send_crossing(link, seq_zero);
  sent_fake = marker_send_crossing(link, seq_fake);
  sent_next = marker_send_crossing(link, seq_next);
  sent_confirm = marker_send_crossing(link, seq_confirm);
  watch_rows(sent20 + delay + 5);
  $display(
      "[tb] round %0d: link %0d (delay %0d) errors from crossing %0d, marker cleared in %0d, set in %0d, next markers in %0d and %0d",
      round, link, delay, sent20, sent_zero, sent_fake, sent_next, sent_confirm);

  read_between("after the loss", RegLinkMasked, sent20 + LostErrorWords / 2 + delay + 20, sent_zero,
               v);
  check(v[link], $sformatf(
        "round %0d: LINK_MASKED %04x after the loss, link %0d masked", round, v[15:0], link));

  // the cleared marker is sent before the set one is armed
  while (link_seq[link] <= seq_zero) @(negedge clk_core);
  link_marker_flip_seq[link] = seq_fake;

  // no confirmed arrival before the next marker has come twice
  read_between("after the corrupted marker", RegLinkStatusBase + 8'(link), sent_fake + 10,
               sent_fake + LostReadSpan, v);
  check(v[9:8] == 2'd0, $sformatf(
        "round %0d: link %0d LINK_STATUS %08x after the marker sent in crossing %0d, expected masked",
        round,
        link,
        v,
        sent_fake
        ));
  read_between("before the confirmation", RegLinkMasked, sent_confirm - 2 * LostReadSpan,
               sent_confirm - 1, v);
  check(v[link], $sformatf(
        "round %0d: LINK_MASKED %04x before the marker of crossing %0d, link %0d masked",
        round,
        v[15:0],
        sent_confirm,
        link
        ));
  deadline = sent_fake + 2 * orbit + 4;
  read_between("after the confirmation", RegLinkMasked, sent_confirm + 8, deadline, v);
  check(!v[link], $sformatf(
        "round %0d: LINK_MASKED %04x after the marker of crossing %0d, link %0d readmitted",
        round,
        v[15:0],
        sent_confirm,
        link
        ));
  read_between("by the bound", RegLinkStatusBase + 8'(link), deadline, deadline + LostReadSpan, v);
  check(v[9:8] == 2'd1 && int'(v[6:0]) == delay && v[23:12] == status0[23:12], $sformatf(
        "round %0d: link %0d LINK_STATUS %08x two orbits after the marker sent in %0d, expected %08x",
        round,
        link,
        v,
        sent_fake,
        status0
        ));

  // first row with the link: two crossings after the repeated marker enters its delay line
  zero_row = marker_row(sent_confirm, delay);
  check(zero_row >= 0, $sformatf(
        "round %0d: row of aligned crossing 0 after crossing %0d", round, sent_confirm + delay));
  confirm = zero_row - delay;
  check(shown_first[link] >= confirm + 2 && shown_first[link] <= confirm + 5, $sformatf(
        "round %0d: link %0d first shown again in row %0d, expected %0d to %0d (marker entered in %0d)",
        round,
        link,
        shown_first[link],
        confirm + 2,
        confirm + 5,
        confirm
        ));
  $display("[tb] round %0d: link %0d shown again from row %0d, marker confirmed in crossing %0d",
           round, link, shown_first[link], confirm);

  rd_counter(CounterBaseAlign + AlignCountersPerLink * link + AlignCntOutOfSync, v);
  check(v[15:0] == 1, $sformatf(
        "round %0d: link %0d out-of-sync count %0d, expected 1", round, link, v[15:0]));
  rd_counter(CounterBaseAlign + AlignCountersPerLink * link + AlignCntReadmit, v);
  check(v[15:0] == 1, $sformatf(
        "round %0d: link %0d readmission count %0d, expected 1", round, link, v[15:0]));
  rd_counter(CounterBaseMonitor + MonOutOfRange, v);
  check(v[15:0] == 0, $sformatf("round %0d: %0d links found out of range", round, v[15:0]));
  check(sm_link_state(link) == LsAligned, $sformatf(
        "round %0d: the model has link %0d aligned (state %0d)", round, link, sm_link_state(link)));
endtask

task automatic test_lost_marker();
  quality_mode = 1;
  for (int n = 0; n < NumLinks; n++) set_phase(n, CorePeriodPs / 4, 0);
  link_offset[LostLatestLink] = LostLatestOffset;
  for (int round = 0; round < LostRounds; round++)
    link_offset[LostLinks[round]] = LostLatestOffset - LostDelays[round];
  bring_up();
  for (int round = 0; round < LostRounds; round++)
    check(
        last_status[LostLinks[round]][9:8] == 2'd1 &&
          int'(last_status[LostLinks[round]][6:0]) == LostDelays[round],
        $sformatf(
        "link %0d aligned with delay %0d (LINK_STATUS %08x)",
        LostLinks[round],
        LostDelays[round],
        last_status[LostLinks[round]]
        ));
  wait_x(sm_active(ActDepth) + 16);
  tready_low_pct = 10;
  accept_ppm = LostAcceptPpm;
  for (int round = 0; round < LostRounds; round++) lost_round(round, last_status[LostLinks[round]]);
  wait_x(1000);
endtask
