localparam int ErrorLinkCount = 4;
localparam int ErrorLinks[ErrorLinkCount] = '{4, 8, 11, 15};
localparam logic [15:0] ErrorLinkMask = 16'h8910;
localparam int ErrorPpm = 1000;
// crossings after an errored stub in which the link gets no other error
localparam int ErrorGap = 3;
localparam int ErrorKinds = 7;
// the first markers enter about 1,000 crossings after the first lock wait ends
localparam int ErrorMarkerOffset = 1040;
localparam int ErrorMarkerSpread = 40;
localparam int ErrorAcceptPpm = 20000;
localparam int ErrorCountAcceptPpm = 30000;
localparam int ErrorCountCrossings = 3 * 3564;
// the COMMAND realign-all starts this many crossings before the markers
localparam int ErrorRealignLead = 1500;
// link whose measurement by COMMAND first takes the arrival from an inverted BC0 bit this many
// crossings before its marker
localparam int ErrorFakeLink = 8;
// a multiple of four, so the inverted BC0 bit has LSBs 00 and gives the arrival
localparam int ErrorFakeLead = 700;
// lock is judged from S + 9, and an error word there can put the end of the wait off a few crossings
localparam int ErrorLockSlack = 60;
localparam int ErrorAdmitRows = 21;

// word error kinds: error propagation, carrier extend, idle, loss of signal, and in a word with
// normal status the order marker, a crossing LSB or the BC0 marker inverted
localparam int KindErrProp = 0;
localparam int KindCarrierExtend = 1;
localparam int KindIdle = 2;
localparam int KindLossOfSignal = 3;
localparam int KindOrder = 4;
localparam int KindLsb = 5;
localparam int KindBc0 = 6;

bit error_on = 1'b0;
longint error_stubs[NumLinks];
longint error_kind_count[ErrorKinds];
// per link: no error in this one stub
longint error_quiet_seq[NumLinks] = '{default: -1};

function automatic int ctl_status(input logic [2:0] ctl);
  if (!ctl[2]) return RxLossOfSignal;
  if (!ctl[1]) return ctl[0] ? RxCarrierExtend : RxIdle;
  return ctl[0] ? RxErrorProp : RxNormal;
endfunction

function automatic void word_fault(input int kind, inout logic [15:0] word, inout logic [2:0] ctl,
                                   inout int unsigned rng);
  case (kind)
    KindErrProp: ctl = 3'b111;
    KindCarrierExtend: ctl = 3'b101;
    KindIdle: ctl = 3'b100;
    KindLossOfSignal: begin
      ctl  = 3'b000;
      word = '0;
    end
    KindOrder: word[15] ^= 1'b1;
    KindLsb: word[12+(xorshift(rng)%2)] ^= 1'b1;
    default: word[14] ^= 1'b1;
  endcase
endfunction

// The driver has just put the first word of a new stub on the pins. An error goes into that word, or
// into the second word before it is sent, and the driver reports the pair to the model as sent.
// Stubs of transmitter crossing 0 are left clean because an error on either of a link's first two
// marker words from E puts its confirmation off by an orbit and keeps the measurement to its limit.
// The stub whose marker the test inverts, and the one an orbit after it, are left clean likewise.
for (genvar n = 0; n < NumLinks; n++) begin : g_word_error
  if (n == 4 || n == 8 || n == 11 || n == 15) begin : g_error_link
    int unsigned rng;
    longint last_seq = -100;

    initial begin
      int unsigned seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      rng = seed * 32'h2C1B_3C6D + n * 32'h297A_2D39 + 32'h5851_F42D;
      void'(xorshift(rng));
    end

    always @(negedge rx_clk[n]) begin
      #1;
      if (error_on && !g_link[n].u_driver.second && g_link[n].u_driver.k != 0 &&
          g_link[n].u_driver.seq - last_seq > ErrorGap &&
          g_link[n].u_driver.seq != link_marker_flip_seq[n] &&
          g_link[n].u_driver.seq != error_quiet_seq[n]) begin
        bit first, hit;
        int kind;
        first = (xorshift(rng) % 1_000_000) < ErrorPpm;
        hit   = first || (xorshift(rng) % 1_000_000) < ErrorPpm;
        if (hit) begin
          logic [15:0] word;
          logic [ 2:0] ctl;
          kind = first ? int'(xorshift(rng) % ErrorKinds) : int'(xorshift(rng) % (KindOrder + 1));
          // a second marker in the orbit after the one the test corrupts would hold its switch to the
          // real marker back by an orbit, so no BC0 error goes there
          if (first && kind == KindBc0 && g_link[n].u_driver.seq > link_marker_flip_seq[n] &&
              g_link[n].u_driver.seq < error_quiet_seq[n])
            kind = KindLsb;
          if (first) begin
            word = g_link[n].u_driver.word0;
            ctl  = g_link[n].u_driver.ctl0;
            word_fault(kind, word, ctl, rng);
            g_link[n].u_driver.word0 = word;
            g_link[n].u_driver.ctl0 = ctl;
            g_link[n].u_driver.status0 = ctl_status(ctl);
            g_link[n].u_driver.rx_data_o = word;
            {g_link[n].u_driver.rx_sd_o, g_link[n].u_driver.rx_dv_o, g_link[n].u_driver.rx_er_o} = ctl;
          end else begin
            word = g_link[n].u_driver.word1;
            ctl  = g_link[n].u_driver.ctl1;
            word_fault(kind, word, ctl, rng);
            g_link[n].u_driver.word1 = word;
            g_link[n].u_driver.ctl1 = ctl;
            g_link[n].u_driver.status1 = ctl_status(ctl);
          end
          last_seq = g_link[n].u_driver.seq;
          error_stubs[n]++;
          error_kind_count[kind]++;
        end
      end
    end
  end
end

// The crossing, in the testbench's count, in which the marker of aligned link n enters its delay
// line, modulo the orbit: its row carries aligned crossing 0, so it lies the link's delay before it.
function automatic int marker_entry(input int n);
  int orbit;
  longint zero_row;
  orbit = sm_active(ActOrbit);
  zero_row = w_now - longint'(sm_aligned_crossing(w_now));
  return int'(((zero_row - longint'(last_status[n][6:0])) % orbit + orbit) % orbit);
endfunction

// first crossing from w on in which the marker of a link entering at entry mod orbit enters
function automatic longint marker_from(input longint w, input int entry);
  int orbit;
  orbit = sm_active(ActOrbit);
  return w + ((longint'(entry) - w) % orbit + orbit) % orbit;
endfunction

// core crossing 0 after the last core reset in the testbench's count: the first strobe sampled at
// the end of an ordinary cycle sets the phase, and crossing 0 is the one after it
function automatic longint core_zero();
  return (t_release + CrossingPs / 2 + CrossingPs - 1) / CrossingPs + 1;
endfunction

// Marker entries of the aligned links, -1 for the others, against the crossings in which the driver
// sends them, and each arrival against the arrival counter, which holds w mod orbit in crossing w
// counted from core crossing 0.
task automatic marker_entries(output int entry[NumLinks]);
  int orbit, sent, late, arrival, origin;
  orbit = sm_active(ActOrbit);
  for (int n = 0; n < NumLinks; n++) begin
    entry[n] = -1;
    if (last_status[n][9:8] != 2'd1) continue;
    entry[n] = marker_entry(n);
    sent = int'((w_now + longint'((orbit - link_k[n]) % orbit)) % orbit);
    late = ((entry[n] - sent) % orbit + orbit) % orbit;
    check(late <= 6, $sformatf(
          "link %0d marker enters in crossing %0d modulo the orbit, %0d after it is sent",
          n,
          entry[n],
          late
          ));
    arrival = int'(last_status[n][23:12]);
    origin  = int'((longint'(entry[n] - arrival) - core_zero()) % orbit + orbit) % orbit;
    check(origin == 0, $sformatf(
          "link %0d arrival %0d, marker entering in crossing %0d modulo the orbit, core crossing 0 in %0d",
          n,
          arrival,
          entry[n],
          core_zero()
          ));
  end
endtask

// Rows from the one after start carry no link before M + 21, and the first row of each link is
// M + 21 or one of the three after it, where every link is shown once in four rows.
task automatic admitted_rows(input string label, input longint measured);
  longint first;
  first = -1;
  for (int n = 0; n < NumLinks; n++)
    if (shown_first[n] >= 0 && (first < 0 || shown_first[n] < first)) first = shown_first[n];
  check(first == measured + ErrorAdmitRows, $sformatf(
        "%s: first row with a link %0d, expected %0d (M %0d)",
        label,
        first,
        measured + ErrorAdmitRows,
        measured
        ));
  for (int n = 0; n < NumLinks; n++) begin
    bit errored;
    errored = ErrorLinkMask[n];
    check(
        shown_first[n] >= measured + ErrorAdmitRows &&
          shown_first[n] <= measured + ErrorAdmitRows + (errored ? 40 : 3),
        $sformatf(
        "%s: link %0d first shown in row %0d, expected from row %0d",
        label,
        n,
        shown_first[n],
        measured + ErrorAdmitRows
        ));
  end
endtask

task automatic aligned_status(input string label, input longint lo, input longint hi,
                              input longint measured);
  logic [31:0] v;
  rd(RegLinkMasked, v);
  check(v[15:0] == 16'h0, $sformatf(
        "%s: LINK_MASKED %04x, expected every link admitted", label, v[15:0]));
  rd(RegAlignStatus, v);
  check(v[3:0] == 4'b1010, $sformatf("%s: ALIGN_STATUS %08x, expected done and aligned", label, v));
  check(lo <= measured + ErrorAdmitRows && hi >= measured + ErrorAdmitRows - 1, $sformatf(
        "%s: ALIGN_STATUS done seen between crossings %0d and %0d, expected from %0d",
        label,
        lo,
        hi,
        measured + ErrorAdmitRows - 1
        ));
endtask

// Errors only inside a window whose counters start at 0, then the aligner's errored-word count of
// every errored link against the stubs given errors.
task automatic error_count(input string label);
  logic [31:0] v;
  longint errored0, out_of_sync0, errored, out_of_sync, total;
  error_on = 1'b0;
  wait_x(200);
  wr(RegCommand, 32'(1 << CmdBitClearCounters));
  wait_x(4);
  errored0 = smd_stat(StatErroredWords);
  out_of_sync0 = smd_stat(StatOutOfSync);
  for (int n = 0; n < NumLinks; n++) error_stubs[n] = 0;
  accept_ppm = ErrorCountAcceptPpm;
  error_on   = 1'b1;
  wait_x(ErrorCountCrossings);
  error_on   = 1'b0;
  accept_ppm = ErrorAcceptPpm;
  wait_x(200);
  total = 0;
  for (int i = 0; i < ErrorLinkCount; i++) begin
    int n;
    n = ErrorLinks[i];
    total += error_stubs[n];
    rd_counter(CounterBaseAlign + AlignCountersPerLink * n + AlignCntErrored, v);
    $display("[tb] %s: link %0d %0d stubs with a word error, aligner counted %0d errored words",
             label, n, error_stubs[n], v[15:0]);
    check(longint'(v[15:0]) == error_stubs[n] && error_stubs[n] > 0, $sformatf(
          "%s: link %0d errored-word count %0d, %0d stubs with a word error",
          label,
          n,
          v[15:0],
          error_stubs[n]
          ));
    rd_counter(CounterBaseAlign + AlignCountersPerLink * n + AlignCntOutOfSync, v);
    check(v[15:0] == 0, $sformatf("%s: link %0d out-of-sync count %0d", label, n, v[15:0]));
  end
  errored = smd_stat(StatErroredWords) - errored0;
  out_of_sync = smd_stat(StatOutOfSync) - out_of_sync0;
  check(errored == total, $sformatf(
        "%s: the model has %0d errored words, %0d stubs with a word error", label, errored, total));
  check(out_of_sync == 0, $sformatf(
        "%s: the model saw %0d out-of-sync declarations", label, out_of_sync));
  rd(RegLinkMasked, v);
  check(v[15:0] == 16'h0, $sformatf("%s: LINK_MASKED %04x after the errors", label, v[15:0]));
  error_on = 1'b1;
endtask

task automatic test_error_realign();
  int entry[NumLinks], first_entry[NumLinks];
  int orbit, realign_at;
  longint lo, hi, measured, start, lock, next, clear_took, t0;

  // the first markers after the core reset enter long after the end of the lock wait
  quality_mode = 1;
  for (int n = 0; n < NumLinks; n++)
    link_offset[n] = ErrorMarkerOffset + (n * 7) % ErrorMarkerSpread;
  error_on = 1'b1;
  watch_rows(0);
  power_up();
  orbit = sm_active(ActOrbit);

  // first realign-all
  wait_x(16);
  at(w_now + 2, 0, CmdBcrCode);
  wait_x(4);
  wait_aligned(w_release, 0, lo, hi);
  handover(lo, hi);
  marker_entries(first_entry);

  // each first marker is confirmed one orbit after it enters
  measured = 0;
  for (int n = 0; n < NumLinks; n++) begin
    if (first_entry[n] < 0) continue;
    next = marker_from(w_release + 8, first_entry[n]);
    check(next - w_release >= 8 + ErrorLockSlack && next - w_release < orbit - 64, $sformatf(
          "link %0d first marker enters in crossing %0d, well after the lock wait", n, next));
    if (next + orbit + 1 > measured) measured = next + orbit + 1;
  end
  $display("[tb] first realign-all: core crossing 0 in %0d, M %0d", core_zero(), measured);
  aligned_status("first realign-all", lo, hi, measured);
  admitted_rows("first realign-all", measured);

  // traffic, then every error of a counted window against the counters
  wait_x(sm_active(ActDepth) + 16);
  tready_low_pct = 10;
  accept_ppm = ErrorAcceptPpm;
  wait_x(2 * orbit);
  error_count("after the first realign-all");

  // realign-all by COMMAND, timed to start well before the next markers
  t0 = w_now;
  wr(RegCommand, 32'(1 << CmdBitClearCounters));
  clear_took = u_i2c.write_sampled_w + 1 - t0;
  realign_at = -1;
  for (int n = NumLinks - 1; n >= 0; n--) if (first_entry[n] >= 0) realign_at = first_entry[n];
  realign_at = ((realign_at - ErrorRealignLead) % orbit + orbit) % orbit;
  while ((w_now + clear_took) % orbit != longint'(realign_at)) @(negedge clk_core);
  wr(RegCommand, 32'(1 << CmdBitRealign));
  start = u_i2c.write_sampled_w + 1;
  for (int n = 0; n < NumLinks; n++)
    check(u_monitor.last_row_seen[n] <= start, $sformatf(
          "link %0d shown in row %0d, after the realign-all started in %0d",
          n,
          u_monitor.last_row_seen[n],
          start
          ));
  watch_rows(start + 1);
  lock = start + 9;
  measured = 0;
  for (int n = 0; n < NumLinks; n++) begin
    if (first_entry[n] < 0) continue;
    next = marker_from(lock, first_entry[n]);
    check(next - lock >= ErrorLockSlack && next - lock < orbit - ErrorLockSlack, $sformatf(
          "link %0d marker enters in crossing %0d, away from the lock wait from %0d", n, next, lock
          ));
    if (next + orbit + 1 > measured) measured = next + orbit + 1;
  end

  // the next marker of each errored link is the first of the measurement, and one link takes its
  // arrival from a BC0 bit set before it
  for (int i = 0; i < ErrorLinkCount; i++) begin
    int n;
    longint marker, sent, fake_sent;
    n = ErrorLinks[i];
    marker = link_seq[n] + longint'((orbit - link_k[n]) % orbit);
    sent = marker_send_crossing(n, marker);
    check(sent > lock && sent < lock + orbit, $sformatf(
          "link %0d sends its first marker of the measurement in crossing %0d", n, sent));
    if (n == ErrorFakeLink) begin
      link_marker_flip_seq[n] = marker - ErrorFakeLead;
      error_quiet_seq[n] = marker - ErrorFakeLead + orbit;
      fake_sent = marker_send_crossing(n, marker - ErrorFakeLead);
      check(fake_sent > w_now + 10 && fake_sent > lock + ErrorLockSlack, $sformatf(
            "link %0d BC0 bit inverted in crossing %0d, after the lock wait", n, fake_sent));
      $display("[tb] link %0d BC0 bit inverted in crossing %0d, marker sent in crossing %0d", n,
               fake_sent, sent);
    end
  end
  $display("[tb] realign-all by COMMAND in crossing %0d: M %0d, limit of the measurement %0d",
           start, measured, lock + 2 * orbit + 2);
  wait_aligned(start, orbit + 200, lo, hi);
  handover(start, hi);
  marker_entries(entry);
  for (int n = 0; n < NumLinks; n++)
    check(entry[n] == first_entry[n], $sformatf(
          "link %0d marker enters in crossing %0d modulo the orbit after the realign-all by COMMAND, was %0d",
          n,
          entry[n],
          first_entry[n]
          ));
  aligned_status("realign-all by COMMAND", lo, hi, measured);
  admitted_rows("realign-all by COMMAND", measured);

  wait_x(sm_active(ActDepth) + 16);
  error_count("after the realign-all by COMMAND");
  for (int kind = 0; kind < ErrorKinds; kind++)
    $display("[tb] error kind %0d: %0d stubs", kind, error_kind_count[kind]);
  accept_ppm = ErrorAcceptPpm;
  wait_x(1000);
endtask
