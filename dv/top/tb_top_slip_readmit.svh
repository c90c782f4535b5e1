localparam int SlipLink = 0;
localparam int SlipLatestLink = 9;
localparam int SlipLatestOffset = 60;
// the link under test leads the latest link by 45 to 55 crossings, every other link lies between
localparam int SlipLeadMin = 45;
localparam int SlipLeadSpan = 11;
localparam int SlipOthersFrom = 20;
localparam int SlipOthersSpan = 36;
localparam int SlipAcceptPpm = 20000;
// A stub reaches the delay line up to four crossings after the crossing it is sent in (two words
// sampled, paired and read from the FIFO), and the first row with a readmitted link is the row after
// its readmission.
localparam int SlipPipeline = 5;
// a register read captures about 1,100 crossings after it starts
localparam int SlipReadLead = 1000;
localparam int SlipReadSpan = 1500;
// stubs sent by the link under test, kept by sequence for the rows that deliver them
localparam int SlipSent = 256;

longint slip_sent_seq[SlipSent] = '{default: -1};
int unsigned slip_sent_stub[SlipSent];
int slip_sent_k[SlipSent];
longint slip_pin_seq = -1;
int slip_pin_k;
logic [15:0] slip_pin_word0;

// rows of the link under test from slip_watch_from on
longint slip_watch_from = -1;
longint slip_last_other = -1;
longint slip_back_row = -1;
longint slip_other_rows = 0;
longint slip_unknown_rows = 0;

// the stub of each sequence from the pins, with the transmitter crossing it was sent for
always @(posedge rx_clk[SlipLink])
  if (link_seq[SlipLink] != slip_pin_seq) begin
    slip_pin_seq = link_seq[SlipLink];
    slip_pin_k = link_k[SlipLink];
    slip_pin_word0 = rx_data[16*SlipLink+:16];
  end else if (slip_pin_seq >= 0) begin
    slip_sent_seq[slip_pin_seq%SlipSent] = slip_pin_seq;
    slip_sent_stub[slip_pin_seq%SlipSent] = {slip_pin_word0, rx_data[16*SlipLink+:16]};
    slip_sent_k[slip_pin_seq%SlipSent] = slip_pin_k;
  end

// 1 when a recent stub of that value was sent for transmitter crossing k, 0 when only for other
// crossings, -1 when none was sent
function automatic int slip_stub_of(input int unsigned stub, input int k);
  int found;
  found = -1;
  for (int i = 0; i < SlipSent; i++)
  if (slip_sent_seq[i] >= 0 && slip_sent_stub[i] == stub) begin
    if (slip_sent_k[i] == k) return 1;
    found = 0;
  end
  return found;
endfunction

always @(negedge clk_core)
  if (rst_core_n && trig_strobe && slip_watch_from >= 0 && w_now - 1 >= slip_watch_from)
    for (int i = 0; i < 4; i++)
      if (trig_frame[37*i+36] && int'(trig_frame[37*i+32+:4]) == SlipLink) begin
        longint row;
        int own;
        row = w_now - 1;
        own = slip_stub_of(trig_frame[37*i+:32], sm_aligned_crossing(row));
        if (own < 0) begin
          slip_unknown_rows++;
        end else if (own == 0) begin
          slip_last_other = row;
          slip_back_row   = -1;
          slip_other_rows++;
        end else if (slip_back_row < 0 && slip_last_other >= 0) begin
          slip_back_row = row;
        end
      end

// one register read whose capture must fall in first..last
task automatic slip_read(input string label, input logic [7:0] addr, input longint first,
                         input longint last, output logic [31:0] value);
  logic [31:0] d[];
  bit ok;
  longint cap;
  wait_until(first - SlipReadLead);
  u_i2c.reg_read(addr, 1, d, ok, cap);
  check(
      ok && cap >= first && cap <= last, $sformatf(
      "%s: register %02x captured in crossing %0d, wanted %0d to %0d", label, addr, cap, first, last
      ));
  value = ok ? d[0] : 32'hFFFF_FFFF;
endtask

// Right after the stub of its crossing `after` the transmitter moves by `step` crossings, keeping its
// crossing LSBs. The marker of the new timing an orbit after its first one confirms the new arrival
// in crossing c, which declares the link out of sync, and the link is back through the new delay
// from the row of c + 2.
task automatic slip_round(input string label, input int after, input int step,
                          input logic [31:0] status0, output logic [31:0] status1);
  int orbit, delay, moved;
  longint seq_after, seq_first, sent_slip, sent_confirm, zero_row, confirm, bound;
  logic [31:0] v;
  orbit = sm_active(ActOrbit);
  delay = int'(status0[6:0]);
  moved = delay + step;
  wr(RegCommand, 32'(1 << CmdBitClearCounters));

  // the slip, armed once the stub of crossing `after` is on the pins
  while (link_k[SlipLink] != after) @(negedge rx_clk[SlipLink]);
  link_slip[SlipLink] = step;
  seq_after = link_seq[SlipLink];
  seq_first = seq_after + 1 + longint'(((-(after + 1 + step)) % orbit + orbit) % orbit);
  sent_slip = marker_send_crossing(SlipLink, seq_after + 1);
  sent_confirm = marker_send_crossing(SlipLink, seq_first + orbit);
  zero_row = marker_row(sent_confirm, moved);
  confirm = zero_row - moved;
  bound = sent_slip + 2 * orbit + SlipPipeline;
  slip_last_other = -1;
  slip_back_row = -1;
  slip_other_rows = 0;
  slip_unknown_rows = 0;
  slip_watch_from = sent_slip;
  check(zero_row >= 0, $sformatf(
        "%s: row of aligned crossing 0 after crossing %0d", label, sent_confirm + moved));
  $display(
      "[tb] %s: link %0d (delay %0d) sends crossing %0d after %0d from crossing %0d, new markers sent in %0d and %0d, confirmation due in %0d",
      label, SlipLink, delay, (after + 1 + step + orbit) % orbit, after, sent_slip,
      marker_send_crossing(SlipLink, seq_first), sent_confirm, confirm);

  // aligned through the old delay until the confirmation, back through the new one after it
  slip_read("before the confirmation", RegLinkStatusBase + 8'(SlipLink), confirm - SlipReadSpan,
            confirm - 4, v);
  check(v[9:8] == 2'd1 && int'(v[6:0]) == delay, $sformatf(
        "%s: link %0d LINK_STATUS %08x before the confirmation, expected aligned with delay %0d",
        label,
        SlipLink,
        v,
        delay
        ));
  slip_read("after the confirmation", RegLinkStatusBase + 8'(SlipLink), confirm + 8,
            confirm + 8 + 2 * SlipReadSpan, status1);
  check(
      status1[9:8] == 2'd1 && int'(status1[6:0]) == moved &&
        int'(status1[23:12]) == ((int'(status0[23:12]) - step) % orbit + orbit) % orbit,
      $sformatf(
      "%s: link %0d LINK_STATUS %08x after the confirmation, expected aligned with delay %0d and arrival %0d",
      label,
      SlipLink,
      status1,
      moved,
      ((int'(status0[23:12]) - step) % orbit + orbit) % orbit
      ));
  rd(RegLinkMasked, v);
  check(v[15:0] == 16'h0, $sformatf("%s: LINK_MASKED %04x", label, v[15:0]));

  // rows: stubs of other crossings only before the confirmation, the link back two rows after it
  $display(
      "[tb] %s: %0d rows with stubs of other crossings, the last in row %0d; link back from row %0d (%0d crossings after the slip)",
      label, slip_other_rows, slip_last_other, slip_back_row, slip_back_row - sent_slip);
  check(slip_unknown_rows == 0, $sformatf(
        "%s: %0d rows with a stub the link did not send", label, slip_unknown_rows));
  check(slip_last_other >= 0 && slip_last_other < confirm, $sformatf(
        "%s: last stub of another crossing in row %0d, confirmation in crossing %0d",
        label,
        slip_last_other,
        confirm
        ));
  check(slip_back_row == confirm + 2, $sformatf(
        "%s: link %0d back from row %0d, expected %0d (confirming marker entered in %0d)",
        label,
        SlipLink,
        slip_back_row,
        confirm + 2,
        confirm
        ));
  check(slip_back_row >= 0 && slip_back_row <= bound, $sformatf(
        "%s: link %0d back from row %0d, slip sent in crossing %0d, due by row %0d",
        label,
        SlipLink,
        slip_back_row,
        sent_slip,
        bound
        ));

  rd_counter(CounterBaseAlign + AlignCountersPerLink * SlipLink + AlignCntOutOfSync, v);
  check(v[15:0] == 1, $sformatf(
        "%s: link %0d out-of-sync count %0d, expected 1", label, SlipLink, v[15:0]));
  rd_counter(CounterBaseAlign + AlignCountersPerLink * SlipLink + AlignCntReadmit, v);
  check(v[15:0] == 1, $sformatf(
        "%s: link %0d readmission count %0d, expected 1", label, SlipLink, v[15:0]));
  rd_counter(CounterBaseMonitor + MonOutOfRange, v);
  check(v[15:0] == 0, $sformatf("%s: %0d links found out of range", label, v[15:0]));
  check(sm_link_state(SlipLink) == LsAligned, $sformatf(
        "%s: the model has link %0d aligned (state %0d)", label, SlipLink, sm_link_state(SlipLink)
        ));
endtask

task automatic test_slip_readmit();
  int unsigned seed, state;
  int lead, delay;
  logic [31:0] status0, status1, status2;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  state = seed * 32'h7FEB_352D + 32'h846C_A68B;
  void'(xorshift(state));
  lead = SlipLeadMin + int'(xorshift(state) % SlipLeadSpan);
  for (int n = 0; n < NumLinks; n++)
    link_offset[n] = SlipOthersFrom + int'(xorshift(state) % SlipOthersSpan);
  link_offset[SlipLatestLink] = SlipLatestOffset;
  link_offset[SlipLink] = SlipLatestOffset - lead;
  bring_up();
  status0 = last_status[SlipLink];
  delay   = int'(status0[6:0]);
  $display("[tb] link %0d leads link %0d by %0d crossings, delay %0d", SlipLink, SlipLatestLink,
           lead, delay);
  check(status0[9:8] == 2'd1 && delay >= lead - 3 && delay <= lead + 3 && delay + 4 <= 63,
        $sformatf(
        "link %0d aligned with delay %0d for a lead of %0d (LINK_STATUS %08x)",
        SlipLink,
        delay,
        lead,
        status0
        ));
  check(last_status[SlipLatestLink][9:8] == 2'd1 && last_status[SlipLatestLink][6:0] == 7'd0,
        $sformatf(
        "link %0d aligned as the latest (LINK_STATUS %08x)",
        SlipLatestLink,
        last_status[SlipLatestLink]
        ));
  wait_x(sm_active(ActDepth) + 16);
  tready_low_pct = 10;
  accept_ppm = SlipAcceptPpm;
  // the link takes a slot in every row it is delivered in
  link_force_best[SlipLink] = 1'b1;
  slip_round("skip four", 0, 4, status0, status1);
  slip_round("step back four", 3, -4, status1, status2);
  check(int'(status2[6:0]) == delay, $sformatf(
        "link %0d delay %0d after both slips, %0d before them", SlipLink, status2[6:0], delay));
  link_force_best[SlipLink] = 1'b0;
  slip_watch_from = -1;
  wait_x(1000);
endtask
