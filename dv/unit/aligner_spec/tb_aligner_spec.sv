module tb_aligner_spec;
  import sey_pkg::*;

  localparam int HistDepth = 8192;
  localparam int ResetXings = 4;
  localparam int RestartXings = 4;
  localparam int CheckLag = 4;
  localparam int Slack = 4;
  localparam int MaxPrint = 12;
  localparam int BlockLen = 64;
  localparam longint WatchdogCycles = 3_000_000;
  localparam int EccLink = 5;
  // crossings a verdict of the design may come after the one the rules give
  localparam int VerdictSlack = 0;
  // realign-all: admission and done this many crossings after the measurement ends
  localparam int AdmitDelay = 20;
  localparam int MeasureEndEarliest = 127;

  typedef enum int {
    ModeOff,
    ModeDisabled,
    ModeDisableWindow,
    ModeRealignPending,
    ModeAdmit,
    ModeAligned,
    ModeSearch
  } mode_e;

  typedef enum int {
    CheckNone,
    CheckStates,
    CheckCounters,
    CheckEnd
  } check_e;

  typedef enum int {
    GenNormal,
    GenFrozen,
    GenDead
  } gen_e;

  typedef enum int {
    TrigNone,
    TrigReset,
    TrigCommand,
    TrigRephase
  } trig_e;

  typedef enum int {
    RaIdle,
    RaPending,
    RaWait,
    RaMeasure,
    RaAdmit
  } realign_e;

  typedef enum int {
    VerdictNone,
    VerdictReadmit,
    VerdictOutOfRange
  } verdict_e;

  // expected link_state codes
  localparam int StMasked = 0;
  localparam int StAligned = 1;
  localparam int StOutOfRange = 2;
  localparam int StDisabled = 3;

  // one-shot flag bits
  localparam int FlagRxError = 0;
  localparam int FlagOrder = 1;
  localparam int FlagParity = 2;
  localparam int FlagRestart = 3;
  localparam int FlagSlip = 4;

  // clock and device under test

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_rx_if rx ();
  sey_aligned_if aligned ();
  sey_inject_if pattern ();
  sey_coord_if coord ();
  sey_align_stat_if stat ();

  logic ecc_single;
  logic ecc_double;
  logic link_error;
  logic out_of_sync;
  logic out_of_range;
  logic align_timeout;
  logic seu;

  sey_aligner dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .timing        (timing),
      .cfg           (cfg),
      .rx            (rx),
      .aligned       (aligned),
      .coord         (coord),
      .inject        (pattern),
      .stat          (stat),
      .ecc_single_o  (ecc_single),
      .ecc_double_o  (ecc_double),
      .link_error_o  (link_error),
      .out_of_sync_o (out_of_sync),
      .out_of_range_o(out_of_range),
      .timeout_o     (align_timeout),
      .seu_o         (seu)
  );

  // bookkeeping of the run

  string test_name = "none";
  int test_fail;
  // failures printed in the current phase of a test
  int phase_fail;
  int tests_passed;
  int tests_failed;
  longint cycles;
  event ev_xing;

  longint unsigned rng_state;

  function automatic int unsigned rnd32();
    rng_state ^= rng_state >> 12;
    rng_state ^= rng_state << 25;
    rng_state ^= rng_state >> 27;
    return 32'((rng_state * 64'h2545_F491_4F6C_DD1D) >> 32);
  endfunction

  function automatic int rnd_below(int limit);
    return int'(rnd32() % 32'(limit));
  endfunction

  function automatic int mod(int value, int base);
    int r;
    r = value % base;
    return (r < 0) ? r + base : r;
  endfunction

  function automatic void fail(string msg);
    test_fail++;
    phase_fail++;
    if (phase_fail <= MaxPrint) $display("FAIL %s: %s", test_name, msg);
    else if (phase_fail == MaxPrint + 1)
      $display("FAIL %s: further failures not printed", test_name);
  endfunction

  function automatic void note(string msg);
    $display("  %s: %s", test_name, msg);
  endfunction

  // the failures of a fault are printed even when the set-up before it failed
  function automatic void begin_phase(string what);
    if (test_fail != 0) note($sformatf("%0d failures before %s", test_fail, what));
    phase_fail = 0;
  endfunction

  // configuration driven by the tests

  logic [NumLinks-1:0] c_enable = '1;
  int c_orbit = 200;
  int c_offset = 0;
  int c_consecutive = 8;
  int c_in_span = 16;
  int c_timeout = 2000;
  // the guard a realign-all takes in the crossing in which it starts
  int c_guard = 2;
  int h_guard[HistDepth];
  int rl_guard = 2;
  int m_guard = 2;
  int al_guard = 2;

  // requests from the tests, applied at the next crossing
  bit req_reset;
  bit req_realign;
  bit req_resync;
  bit req_rephase;
  bit req_clear;
  logic [NumLinks-1:0][AlignCountersPerLink-1:0] req_counter_clear;
  bit req_apply;
  bit apply_armed;
  int apply_value;
  bit hold_reset = 1'b1;

  // timing state
  int k_cur = -1;
  int k_row = -1;
  int cycles_left;
  int reset_left;
  bit prev_reset = 1'b1;
  int k_release = 0;
  int delta = 0;
  bit delta_known;

  // link generators
  int g_lc[NumLinks];
  gen_e g_mode[NumLinks];
  stub_t g_frozen[NumLinks];
  int g_restart_left[NumLinks];
  bit g_hold[NumLinks];
  int g_rate[NumLinks];
  logic [4:0] g_os_flags[NumLinks];
  stub_t g_os_xor[NumLinks];
  int g_stim_clean[NumLinks];
  int g_timing_k[NumLinks];
  int g_timing_shift[NumLinks];
  int g_bc0_last[NumLinks];
  bit g_search_kinds;
  bit g_rq_seen[NumLinks];
  int g_rq_count[NumLinks];

  // history of every crossing
  rx_stub_t h_word[NumLinks][HistDepth];
  int h_bc0_last[NumLinks][HistDepth];
  int h_stim_clean[NumLinks][HistDepth];
  int h_timing_k[NumLinks][HistDepth];
  int h_timing_shift[NumLinks][HistDepth];
  logic [NumLinks-1:0] h_locked[HistDepth];
  logic [NumLinks-1:0] h_enable[HistDepth];
  bit h_reset[HistDepth];
  bit h_trig[HistDepth];
  trig_e h_trig_kind[HistDepth];
  int h_timeout[HistDepth];
  int h_orbit[HistDepth];
  bit h_resync[HistDepth];
  bit h_clear_all[HistDepth];
  logic [NumLinks-1:0][AlignCountersPerLink-1:0] h_counter_clear[HistDepth];
  bit o_ecc_single[HistDepth];
  bit o_ecc_double[HistDepth];
  aligned_row_t o_row[HistDepth];
  int o_strobes[HistDepth];
  logic [BxW-1:0] o_bx[HistDepth];
  bit o_disc[HistDepth];
  logic [BxW-1:0] i_bx[HistDepth];
  // statuses of each crossing and out-of-range pulses in the tick of their row
  logic [NumLinks-1:0] o_out_of_range[HistDepth];
  logic [NumLinks-1:0] o_state_range[HistDepth];
  bit o_done[HistDepth];
  bit o_oor_pulse[HistDepth];
  bit first_cycle;

  // search at the delay-line input: the run's arrival (the crossing of its marker) and its
  // confirmation at the start of each crossing and after its word, whether the word was errored
  // for the search or confirmed the arrival, and the first crossing of the run the word belongs to
  int s_arrival[NumLinks][HistDepth];
  bit s_confirmed[NumLinks][HistDepth];
  int r_arrival[NumLinks][HistDepth];
  bit r_confirmed[NumLinks][HistDepth];
  bit r_errored[NumLinks][HistDepth];
  bit r_confirms[NumLinks][HistDepth];
  int r_start[NumLinks][HistDepth];
  logic [1:0] tr_expect[NumLinks];
  int tr_arrival[NumLinks];
  bit tr_confirmed[NumLinks];
  int tr_consec[NumLinks];
  int tr_span[NumLinks];
  int tr_markers[NumLinks];
  int tr_marker_k[NumLinks];
  int tr_start[NumLinks];
  // arrival, modulo the orbit, that the link's delay follows in each crossing
  int m_follow[NumLinks][HistDepth];
  logic [NumLinks-1:0] m_oor_row[HistDepth];
  bit m_pulse_row[HistDepth];

  // alarm pulses of the current test
  int p_oos;
  int p_err;
  int p_timeout;
  int p_oor;
  int p_ecc_single;
  int p_ecc_double;
  bit ecc_allowed;
  int p_seu;

  // realign-all by the specification's timing
  realign_e ra_phase = RaIdle;
  int ra_start;
  int ra_wait_end;
  int ra_end = -1;
  int ra_quiet_from = -1;
  int ra_quiet_to = -1;
  logic [NumLinks-1:0] ra_part;
  logic [NumLinks-1:0] ra_dropped;
  bit ra_restart_all;
  int m_release;
  bit rl_timeout;

  // alignment computed from the specification rules
  bit al_valid;
  int al_k;
  int al_ref;
  int al_orbit;
  int al_offset;
  logic [NumLinks-1:0] al_span;
  logic [NumLinks-1:0] al_locked;
  int al_auto[NumLinks];
  int al_arrival[NumLinks];
  int al_count;

  // the row of crossing w holds the words entering in w less their delays, checked once on
  // the first aligned BC0 row
  int pipe = 0;
  bit pipe_seen;
  int disc_count;
  int disc_outside;
  int disc_apply;
  int cleared_oos;
  int cleared_err;

  // shadow apply of a new global offset
  int apply_k = -1;
  int apply_new;

  // delay-line double error on link EccLink, made at crossing ecc_flip_k
  int ecc_flip_k = -1;
  int ecc_seen;

  // check requested by a test
  check_e chk_kind = CheckNone;
  string chk_what;
  int chk_state[NumLinks];

  // reference model state, one entry per link
  mode_e m_mode[NumLinks];
  int m_delay[NumLinks];
  int m_delay_old[NumLinks];
  int m_consec[NumLinks];
  int m_span_cnt[NumLinks];
  bit m_seen0[NumLinks];
  bit m_missing0[NumLinks];
  int m_other[NumLinks];
  int m_enable_k[NumLinks];
  int m_window_end[NumLinks];
  int m_oos_k[NumLinks];
  int m_ref;
  int m_orbit;
  int m_offset;
  int m_next = 0;
  int m_last_readmit[NumLinks];
  int m_readmit_time[NumLinks];
  int m_arrival[NumLinks];
  int m_judge_from[NumLinks];
  int m_due[NumLinks];
  bit m_late_told[NumLinks];
  bit m_oor[NumLinks];
  logic [NumLinks-1:0] m_restart;
  logic [NumLinks-1:0] m_drop;

  // model counts of the current test
  int m_cnt_err[NumLinks];
  int m_cnt_oos[NumLinks];
  int m_cnt_readmit[NumLinks];
  int m_cnt_admit[NumLinks];
  int m_cnt_misplaced[NumLinks];
  int m_cnt_missing[NumLinks];
  int m_cnt_oor[NumLinks];
  bit m_diverged[NumLinks];
  // what the design showed of out-of-range verdicts
  int d_oor_rise[NumLinks];
  int d_oor_fall[NumLinks];
  int d_oor_count[NumLinks];
  int m_oor_lost[NumLinks];
  int p_oor_xings;
  int d_pulse_k;
  // rows of one link whose clean words must be the input at a known delay
  int watch_link = -1;
  int watch_delay;
  int watch_wrong;
  int ref_bx_seen = -1;
  int bx_lag = -1;
  int al_tests;
  int trace_link = -1;
  int trace_from = 0;
  int trace_to = 0;
  int m_trig_k = -1;

  // stub generation

  function automatic stub_t make_stub(int lc);
    stub_t s;
    s = stub_t'(rnd32());
    s[StubOrder1Bit] = 1'b1;
    s[StubBc0Bit] = (lc == 0);
    s[StubBxLsbHi:StubBxLsbLo] = 2'(lc);
    s[StubOrder2Bit] = 1'b0;
    return s;
  endfunction

  function automatic rx_stub_t gen_word(int n, bit in_reset);
    rx_stub_t w;
    stub_t s;
    int lc;
    int kind;
    lc = g_lc[n];
    g_lc[n] = mod(lc + 1, c_orbit);
    w = '0;
    w.present = 1'b1;
    case (g_mode[n])
      GenFrozen: begin
        s = g_frozen[n];
        g_stim_clean[n] = k_cur + 1;
      end
      GenDead: begin
        s = stub_t'(rnd32());
        w.rx_error = 1'b1;
        g_stim_clean[n] = k_cur + 1;
      end
      default: s = make_stub(lc);
    endcase
    if (in_reset && g_restart_left[n] < RestartXings) g_restart_left[n] = RestartXings;
    if (g_restart_left[n] > 0) begin
      w.restart = 1'b1;
      if (!in_reset) g_restart_left[n]--;
      if (g_restart_left[n] == 0) g_stim_clean[n] = k_cur + 1;
    end
    if (g_rate[n] > 0 && rnd_below(1_000_000) < g_rate[n]) begin
      // the search kinds: a status, an order error, an LSB or the marker
      if (g_search_kinds) begin
        kind = rnd_below(4);
        if (kind >= 2) kind++;
      end else kind = rnd_below(6);
      g_stim_clean[n] = k_cur + 1;
      case (kind)
        0: w.rx_error = 1'b1;
        1: begin
          w.order_error = 1'b1;
          if (rnd_below(2) == 0) s[StubOrder1Bit] = ~s[StubOrder1Bit];
          else s[StubOrder2Bit] = ~s[StubOrder2Bit];
        end
        2: w.parity_error = 1'b1;
        3: s[StubBxLsbLo+rnd_below(2)] ^= 1'b1;
        4: s[StubBc0Bit] ^= 1'b1;
        default: s[rnd_below(15)] ^= 1'b1;
      endcase
    end
    if (g_os_flags[n][FlagRxError]) w.rx_error = 1'b1;
    if (g_os_flags[n][FlagOrder]) w.order_error = 1'b1;
    if (g_os_flags[n][FlagParity]) w.parity_error = 1'b1;
    if (g_os_flags[n][FlagRestart]) w.restart = 1'b1;
    if (g_os_flags[n][FlagSlip]) w.slip = 1'b1;
    s ^= g_os_xor[n];
    g_os_flags[n] = '0;
    g_os_xor[n] = '0;
    w.stub = s;
    return w;
  endfunction

  function automatic bit word_clean(rx_stub_t w);
    return w.present && !w.rx_error && !w.order_error && !w.parity_error && !w.restart && !w.slip;
  endfunction

  // span rule of the specification, on the arrivals the runs hold at the start of crossing M
  function automatic void compute_alignment(int k, logic [NumLinks-1:0] locked);
    int best;
    int best_count;
    int count;
    int m;
    int diff;
    int p[NumLinks];
    int orbit;
    orbit = h_orbit[mod(k, HistDepth)];
    al_valid = 1'b1;
    al_k = k + AdmitDelay;
    al_orbit = orbit;
    al_offset = c_offset;
    al_locked = locked;
    al_span = '0;
    al_count++;
    al_tests++;
    best = -1;
    best_count = 0;
    for (int n = 0; n < NumLinks; n++) begin
      p[n] = locked[n] ? mod(r_arrival[n][mod(k-1, HistDepth)], orbit) : 0;
      al_arrival[n] = p[n];
      al_auto[n] = -1;
    end
    for (int i = 0; i < NumLinks; i++) begin
      if (!locked[i]) continue;
      count = 0;
      for (int j = 0; j < NumLinks; j++) begin
        if (locked[j] && mod(p[j] - p[i], orbit) < AlignSpan) count++;
      end
      if (count > best_count) begin
        best_count = count;
        best = i;
      end
    end
    if (best < 0) begin
      al_ref = 0;
      return;
    end
    m = 0;
    for (int j = 0; j < NumLinks; j++) begin
      diff = mod(p[j] - p[best], orbit);
      if (locked[j] && diff < AlignSpan) begin
        al_span[j] = 1'b1;
        if (diff > m) m = diff;
      end
    end
    al_guard = rl_guard;
    al_ref   = mod(p[best] + m + al_guard, orbit);
    for (int n = 0; n < NumLinks; n++) begin
      if (al_span[n]) al_auto[n] = mod(al_ref - p[n], orbit);
    end
  endfunction

  // reference model of the delay line output

  function automatic int threshold(int value);
    return (value == 0) ? 1 : value;
  endfunction

  function automatic void expect_word(int n, int kc, int delay, output aligned_word_t e,
                                      output bit err, output int a, output rx_stub_t w);
    int t;
    t = kc - pipe;
    w = h_word[n][mod(t-delay, HistDepth)];
    a = mod(t - m_ref - m_offset, m_orbit);
    err = !word_clean(w) || (w.stub[StubBxLsbHi:StubBxLsbLo] != 2'(a)) ||
        (w.stub[StubBc0Bit] != (a == 0));
    e.stub = w.stub;
    if (err) e.status = StatusErrored;
    else e.status = w.stub[StubValidBit] ? StatusValid : StatusEmpty;
  endfunction

  function automatic string word_str(aligned_word_t x);
    return $sformatf("{%0d,%08x}", x.status, x.stub);
  endfunction

  function automatic bit is_masked(aligned_word_t x);
    return x.status == StatusMasked;
  endfunction

  function automatic void check_masked(int n, int kc, aligned_word_t got);
    if (got.stub != '0)
      fail($sformatf("k %0d link %0d masked with nonzero stub %08x", kc, n, got.stub));
  endfunction

  function automatic void reset_link_counts(int n);
    m_consec[n] = 0;
    m_span_cnt[n] = 0;
    m_seen0[n] = 1'b0;
    m_missing0[n] = 1'b0;
    m_other[n] = 0;
  endfunction

  // a word written before the flip and read after it is errored; within a crossing of either
  // end the intra-crossing RAM timing decides, so both outcomes are accepted there
  function automatic void ecc_expect(int kc, int delay, aligned_word_t got, inout aligned_word_t e,
                                     inout bit err);
    int written;
    bit possible;
    bit certain;
    if (e.status == StatusErrored) return;
    written  = kc - pipe - delay;
    possible = written <= ecc_flip_k + 1 && kc >= ecc_flip_k - 1;
    certain  = written <= ecc_flip_k - 3 && kc >= ecc_flip_k + 2;
    if (certain || (possible && got.status == StatusErrored)) begin
      e.status = StatusErrored;
      err = 1'b1;
      ecc_seen++;
    end
  endfunction

  // masked, and judged from crossing first on
  function automatic void start_search(int n, int first);
    m_mode[n] = ModeSearch;
    m_judge_from[n] = first;
    m_due[n] = -1;
    m_late_told[n] = 1'b0;
    m_oor[n] = 1'b0;
  endfunction

  function automatic void step_aligned(int n, int kc, aligned_word_t got, bit no_oos);
    aligned_word_t e;
    bit err;
    bit oos;
    bit bc0;
    int a;
    rx_stub_t w;
    rx_stub_t entering;
    bit moved;
    int se;
    expect_word(n, kc, m_delay[n], e, err, a, w);
    se = mod(kc - pipe, HistDepth);
    entering = h_word[n][se];
    // the entering word confirms an arrival whose delay is not the link's, or out of range
    moved = r_confirms[n][se] &&
        mod(m_ref - mod(r_arrival[n][se], h_orbit[se]), m_orbit) + m_offset != m_delay[n];
    if (n == EccLink && ecc_flip_k >= 0) ecc_expect(kc, m_delay[n], got, e, err);
    bc0 = w.stub[StubBc0Bit];
    if (a % BlockLen == 0) m_span_cnt[n] = 0;
    if (a == 0) begin
      m_seen0[n] = 1'b1;
      m_missing0[n] = !bc0;
      m_other[n] = 0;
    end
    if (bc0 && a != 0) m_other[n]++;
    if (err) begin
      m_consec[n]++;
      m_span_cnt[n]++;
    end else begin
      m_consec[n] = 0;
    end
    // a receiver slip or restart acts as its flagged word enters the delay line
    oos = !no_oos &&
        (entering.restart || entering.slip || (m_consec[n] >= threshold(c_consecutive)) ||
         (m_span_cnt[n] >= threshold(c_in_span)) ||
         (a == m_orbit - 1 && m_seen0[n] && m_missing0[n] && m_other[n] == 1) || moved);
    if (oos) e.status = StatusErrored;
    if (a == 0 && !is_masked(got)) ref_bx_seen = int'(o_bx[mod(kc, HistDepth)]);
    if (got != e) begin
      string why;
      why = moved ? ", out of sync here on a new arrival" : oos ? ", out of sync here" : "";
      m_diverged[n] = 1'b1;
      fail($sformatf(
           "k %0d link %0d aligned crossing %0d delay %0d: expected %s got %s%s",
           kc,
           n,
           a,
           m_delay[n],
           word_str(
               e
           ),
           word_str(
               got
           ),
           why
           ));
      if (is_masked(got)) begin
        check_masked(n, kc, got);
        m_delay_old[n] = m_delay[n];
        m_oos_k[n] = kc;
        start_search(n, kc);
        return;
      end
    end
    if (e.status == StatusErrored) m_cnt_err[n]++;
    if (bc0 && a != 0) m_cnt_misplaced[n]++;
    if (!bc0 && a == 0) m_cnt_missing[n]++;
    if (oos) begin
      m_cnt_oos[n]++;
      m_delay_old[n] = m_delay[n];
      m_oos_k[n] = kc;
      start_search(n, kc + 1);
    end
  endfunction

  // readable data begins with the run, or after the last corrupted word when the run goes on.
  // A transmitter timing change within the run is bounded only when it is a slip by a multiple
  // of four of an aligned link with clean words from the slip on, because the confirmation of
  // the new arrival then declares it out of sync.
  function automatic void step_readmit(int n, int kc, aligned_word_t got, int arrival);
    int x;
    int sx;
    int auto_delay;
    int clean;
    bit timing_kept;
    bit slip_kept;
    x = kc - 1;
    sx = mod(x, HistDepth);
    auto_delay = mod(m_ref - arrival, m_orbit);
    if (auto_delay > AlignSkewMax + m_guard)
      fail($sformatf(
           "k %0d link %0d readmitted with automatic delay %0d out of range", kc, n, auto_delay));
    clean = r_start[n][mod(x, HistDepth)];
    if (h_stim_clean[n][mod(x, HistDepth)] > clean) clean = h_stim_clean[n][mod(x, HistDepth)];
    if (m_enable_k[n] > clean) clean = m_enable_k[n];
    m_last_readmit[n] = kc;
    m_readmit_time[n] = x - clean;
    timing_kept = h_timing_k[n][sx] <= r_start[n][sx];
    slip_kept = h_timing_k[n][sx] == clean && h_timing_shift[n][sx] % 4 == 0 && m_oos_k[n] >= clean;
    if (x - clean > 2 * m_orbit && (timing_kept || slip_kept))
      fail($sformatf(
           "k %0d link %0d readmitted in crossing %0d, %0d crossings after readable data began, over two orbits",
           kc,
           n,
           x,
           x - clean
           ));
    m_mode[n] = ModeAligned;
    m_delay[n] = auto_delay + m_offset;
    m_arrival[n] = arrival;
    m_cnt_readmit[n]++;
    reset_link_counts(n);
    step_aligned(n, kc, got, 1'b0);
  endfunction

  // judged in crossing x on an arrival confirmed before x when the word of x is not errored for
  // the search, and readmitted only when the delay of x - 1 already followed that arrival
  function automatic verdict_e verdict(int n, int x);
    int s;
    int sp;
    int arrival;
    s  = mod(x, HistDepth);
    sp = mod(x - 1, HistDepth);
    if (x < m_judge_from[n] || !s_confirmed[n][s] || r_errored[n][s]) return VerdictNone;
    arrival = mod(s_arrival[n][s], h_orbit[s]);
    if (mod(m_ref - arrival, m_orbit) > AlignSkewMax + m_guard) return VerdictOutOfRange;
    if (m_follow[n][sp] != arrival) return VerdictNone;
    return VerdictReadmit;
  endfunction

  function automatic string arrival_str(int arrival, bit is_confirmed, int orbit);
    string text;
    if (arrival < 0) return "none";
    text = $sformatf("%0d", mod(arrival, orbit));
    if (is_confirmed) text = {text, " confirmed"};
    return text;
  endfunction

  // the search in crossing k: its run, and its arrival before and after the word of k
  function automatic string run_str(int n, int k);
    int s;
    string text;
    s = mod(k, HistDepth);
    text = $sformatf(
        "run from %0d, arrival %s, after the word %s",
        r_start[n][s],
        arrival_str(
            s_arrival[n][s], s_confirmed[n][s], h_orbit[s]
        ),
        arrival_str(
            r_arrival[n][s], r_confirmed[n][s], h_orbit[s]
        )
    );
    if (r_errored[n][s]) text = {text, ", errored"};
    return text;
  endfunction

  // the row of kc is the first with the link when it is readmitted in crossing kc - 1
  function automatic void step_search(int n, int kc, aligned_word_t got);
    verdict_e v;
    int x;
    int arrival;
    string range;
    x = kc - 1;
    range = m_oor[n] ? "out of range" : "in range";
    v = m_oor[n] ? VerdictNone : verdict(n, x);
    if (v != VerdictReadmit) m_due[n] = -1;
    else if (m_due[n] < 0) m_due[n] = x;
    if (!is_masked(got)) begin
      if (v != VerdictReadmit)
        fail($sformatf(
             "k %0d link %0d readmitted in crossing %0d, the rules give no readmission there (%s, %s)",
             kc,
             n,
             x,
             run_str(
                 n, x
             ),
             range
             ));
      arrival = s_arrival[n][mod(x, HistDepth)];
      if (arrival < 0) arrival = r_arrival[n][mod(x, HistDepth)];
      if (arrival < 0) arrival = h_bc0_last[n][mod(x, HistDepth)];
      step_readmit(n, kc, got, mod(arrival, m_orbit));
      return;
    end
    check_masked(n, kc, got);
    if (m_due[n] >= 0 && x >= m_due[n] + VerdictSlack && !m_late_told[n]) begin
      m_late_told[n] = 1'b1;
      fail($sformatf(
           "k %0d link %0d not readmitted in crossing %0d (%s, reference %0d)",
           kc,
           n,
           m_due[n],
           run_str(
               n, m_due[n]
           ),
           m_ref
           ));
    end
  endfunction

  // admission in crossing kc: the span without the links whose arrival lost its confirmation
  // since M, and a confirmed link outside the span is out of range without a count unless the
  // word of kc is errored for the search
  function automatic void apply_alignment(int kc);
    int s;
    s = mod(kc, HistDepth);
    m_ref = al_ref;
    m_guard = al_guard;
    m_orbit = al_orbit;
    m_offset = al_offset;
    for (int n = 0; n < NumLinks; n++) begin
      if (m_mode[n] == ModeOff || m_mode[n] == ModeDisabled || m_mode[n] == ModeDisableWindow)
        continue;
      m_delay_old[n] = -1;
      m_enable_k[n]  = -1;
      if (al_span[n] && !ra_dropped[n]) begin
        m_mode[n] = ModeAdmit;
        m_delay[n] = al_auto[n] + al_offset;
        m_arrival[n] = al_arrival[n];
      end else begin
        start_search(n, kc + 1);
        m_oor[n] = al_locked[n] && !al_span[n] && !ra_dropped[n] && !r_errored[n][s];
      end
    end
  endfunction

  // every link delayed by the new offset from the discontinuity row on
  function automatic void switch_offset(int offset);
    for (int n = 0; n < NumLinks; n++) begin
      m_delay[n] = m_delay[n] - m_offset + offset;
      if (m_delay_old[n] >= 0) m_delay_old[n] = m_delay_old[n] - m_offset + offset;
    end
    m_offset = offset;
  endfunction

  function automatic void new_run(int n, int first);
    tr_arrival[n] = -1;
    tr_confirmed[n] = 1'b0;
    tr_consec[n] = 0;
    tr_span[n] = 0;
    tr_markers[n] = 0;
    tr_marker_k[n] = -1;
    tr_start[n] = first;
  endfunction

  // the search after the word entering in crossing kc; restart makes that word the first of a
  // new run, and drop leaves it out, the next word starting the run
  function automatic void track_word(int n, int kc, bit restart, bit drop);
    int s;
    int orbit;
    rx_stub_t w;
    logic [1:0] lsb;
    logic [1:0] expected;
    bit marker;
    bit held;
    bit at_marker;
    bit readable;
    bit errored;
    bit ended;
    bit frozen;
    bit confirms;
    s = mod(kc, HistDepth);
    orbit = h_orbit[s];
    w = h_word[n][s];
    if (restart || drop) new_run(n, drop ? kc + 1 : kc);
    s_arrival[n][s] = tr_arrival[n];
    s_confirmed[n][s] = tr_confirmed[n];
    r_start[n][s] = tr_start[n];
    if (drop) begin
      r_arrival[n][s]   = -1;
      r_confirmed[n][s] = 1'b0;
      r_errored[n][s]   = 1'b1;
      r_confirms[n][s]  = 1'b0;
      return;
    end
    marker = w.stub[StubBc0Bit];
    lsb = w.stub[StubBxLsbHi:StubBxLsbLo];
    held = tr_arrival[n] >= 0;
    at_marker = held && mod(kc - tr_arrival[n], orbit) == 0;
    // no marker gives or becomes the arrival in M, nor in M + 1 to M + 20 when the realign-all
    // confirmed an arrival
    frozen = kc == ra_end || (ra_phase == RaAdmit && kc > ra_end && kc <= ra_end + AdmitDelay);
    if (mod(kc - m_release + delta, orbit) % BlockLen == 0) tr_span[n] = 0;

    // a marker is readable by its own LSBs 00, any other word by the LSBs counted from the
    // arrival while one is held
    expected = at_marker ? 2'd0 : tr_expect[n];
    readable = word_clean(w) && (marker ? lsb == 2'd0 : !held || lsb == expected);
    tr_expect[n] = expected + 2'd1;

    // errored words and the end of the run
    errored = !readable || (held && marker != at_marker);
    if (errored) begin
      tr_consec[n]++;
      tr_span[n]++;
    end else tr_consec[n] = 0;
    ended = w.restart || w.slip || tr_consec[n] >= threshold(c_consecutive) ||
        tr_span[n] >= threshold(c_in_span);

    // arrival, confirmation and the one-other-marker switch
    confirms = 1'b0;
    if (!held) begin
      if (readable && marker && !frozen) begin
        tr_arrival[n] = kc;
        tr_expect[n]  = 2'd1;
        tr_markers[n] = 0;
      end
    end else if (at_marker) begin
      // a lack is judged whatever its LSBs, and an unreadable word with the marker changes
      // nothing, so the markers counted so far stay for the next marker crossing
      if (readable && marker) begin
        tr_confirmed[n] = 1'b1;
        tr_markers[n]   = 0;
        confirms        = 1'b1;
      end else if (word_clean(w) && !marker) begin
        tr_confirmed[n] = 1'b0;
        if (tr_markers[n] == 1 && !frozen) tr_arrival[n] = tr_marker_k[n];
        tr_markers[n] = 0;
      end
    end else if (readable && marker) begin
      // a marker in M to M + 20 counts as more than one, so the next lack keeps the arrival
      if (frozen) tr_markers[n] = 2;
      else if (tr_markers[n] == 0) tr_marker_k[n] = kc;
      if (tr_markers[n] < 2) tr_markers[n]++;
    end

    if (ended) new_run(n, kc + 1);
    r_arrival[n][s]   = tr_arrival[n];
    r_confirmed[n][s] = tr_confirmed[n];
    r_errored[n][s]   = errored;
    r_confirms[n][s]  = confirms;
  endfunction

  // realign-all: start, wait for lock and end of the measurement, before the words of kc
  function automatic void realign_begin(int kc);
    int s;
    int count;
    logic [NumLinks-1:0] locked;
    logic [NumLinks-1:0] taking;
    logic [NumLinks-1:0] done_links;
    s = mod(kc, HistDepth);
    if (h_trig[s]) begin
      case (h_trig_kind[s])
        // The aligner leaves reset with the default orbit, so any other configured
        // orbit takes effect in the first crossing as an orbit change and starts
        // the realign-all there.
        TrigReset: begin
          ra_start  = (c_orbit == OrbitDefault) ? kc - 1 : kc;
          m_release = kc;
        end
        TrigRephase: ra_start = kc + 1;
        default: ra_start = kc;
      endcase
      ra_phase = RaPending;
      m_trig_k = kc;
      rl_guard = h_guard[mod(ra_start, HistDepth)];
      ra_quiet_from = ra_start;
      ra_quiet_to = -1;
    end
    if (ra_phase == RaPending && kc == ra_start + 1) begin
      ra_phase = RaWait;
      for (int n = 0; n < NumLinks; n++) begin
        m_oor[n] = 1'b0;
        if (!h_enable[s][n]) m_mode[n] = ModeDisabled;
        else m_mode[n] = ModeRealignPending;
      end
    end
    if (ra_phase == RaWait && kc > ra_start) begin
      count = kc - ra_start - 1;
      for (int n = 0; n < NumLinks; n++)
      locked[n] = h_locked[s][n] && !h_word[n][s].rx_error && h_enable[s][n];
      if ((count >= 8 && locked == h_enable[s]) || count >= ((h_timeout[s] > 8) ? h_timeout[s] : 8))
      begin
        ra_wait_end = kc;
        ra_part = locked;
        rl_timeout = (locked != h_enable[s]);
        ra_restart_all = 1'b1;
        ra_phase = RaMeasure;
      end
    end else if (ra_phase == RaMeasure) begin
      taking = ra_part & h_enable[s];
      done_links = '0;
      for (int n = 0; n < NumLinks; n++)
      done_links[n] = taking[n] && r_confirmed[n][mod(kc-1, HistDepth)];
      if ((kc >= m_release + MeasureEndEarliest && done_links == taking) ||
          kc == ra_wait_end + 2 * h_orbit[s] + 2) begin
        ra_end = kc;
        note($sformatf(
             "measurement from crossing %0d ends in %0d, links %04x confirmed",
             ra_wait_end,
             kc,
             done_links
             ));
        if (done_links == '0) begin
          ra_phase = RaWait;
          ra_start = kc;
        end else begin
          compute_alignment(kc, done_links);
          ra_dropped = '0;
          ra_phase   = RaAdmit;
        end
      end
    end
  endfunction

  // realign-all admission, after the words of kc
  function automatic void realign_end(int kc);
    int s;
    s = mod(kc, HistDepth);
    if (ra_phase != RaAdmit) return;
    if (kc < ra_end + AdmitDelay) begin
      for (int n = 0; n < NumLinks; n++)
      if (al_locked[n] && !r_confirmed[n][s]) ra_dropped[n] = 1'b1;
      return;
    end
    apply_alignment(kc);
    ra_phase = RaIdle;
    ra_quiet_to = kc;
    if (!o_done[s] || o_done[mod(kc-1, HistDepth)])
      fail($sformatf(
           "k %0d: ALIGN_STATUS done %0d in crossing %0d and %0d in %0d, the measurement ended in %0d",
           kc,
           o_done[mod(
               kc-1, HistDepth
           )],
           kc - 1,
           o_done[s],
           kc,
           ra_end
           ));
  endfunction

  // out-of-range statuses and pulses of the design against the model
  function automatic void compare_ranges(int kc, bit quiet);
    int s;
    int sp;
    bit match;
    bit expected;
    s  = mod(kc, HistDepth);
    sp = mod(kc - 1, HistDepth);
    for (int n = 0; n < NumLinks; n++) begin
      if (o_state_range[s][n] != o_out_of_range[s][n])
        fail($sformatf(
             "k %0d link %0d state out of range %0d, out_of_range %0d",
             kc,
             n,
             o_state_range[s][n],
             o_out_of_range[s][n]
             ));
      if (o_out_of_range[s][n] && !o_out_of_range[sp][n]) begin
        d_oor_rise[n] = kc;
        d_oor_count[n]++;
      end
      if (!o_out_of_range[s][n] && o_out_of_range[sp][n]) d_oor_fall[n] = kc;
      if (quiet || !(m_mode[n] inside {ModeSearch, ModeAligned, ModeAdmit})) continue;
      match = 1'b0;
      for (int j = 0; j <= VerdictSlack; j++)
      if (o_out_of_range[s][n] == m_oor_row[mod(kc-j, HistDepth)][n]) match = 1'b1;
      if (!match)
        fail($sformatf(
             "k %0d link %0d out_of_range %0d, expected %0d (%s)",
             kc,
             n,
             o_out_of_range[s][n],
             m_oor_row[s][n],
             run_str(
                 n, kc
             )
             ));
    end
    expected = 1'b0;
    for (int j = 0; j <= VerdictSlack; j++) expected |= m_pulse_row[mod(kc-j, HistDepth)];
    if (o_oor_pulse[s] && !expected)
      fail($sformatf("k %0d: out_of_range_o pulsed, no link found out of range", kc));
    if (!o_oor_pulse[s] && m_pulse_row[mod(kc-VerdictSlack, HistDepth)]) begin
      expected = 1'b0;
      for (int j = 0; j <= VerdictSlack; j++) expected |= o_oor_pulse[mod(kc-j, HistDepth)];
      if (!expected)
        fail($sformatf(
             "k %0d: a link found out of range in crossing %0d, out_of_range_o not pulsed",
             kc,
             kc - VerdictSlack
             ));
    end
    if (o_oor_pulse[s]) begin
      p_oor_xings++;
      d_pulse_k = kc;
    end
  endfunction

  function automatic void check_crossing(int kc);
    int s;
    int sp;
    aligned_word_t got;
    bit quiet;
    bit no_oos;
    s = mod(kc, HistDepth);
    sp = mod(kc - 1, HistDepth);
    m_pulse_row[s] = 1'b0;
    // the row of the crossing before a core reset would go out in the reset's first cycle
    if (h_reset[s] || h_reset[mod(kc+1, HistDepth)]) begin
      for (int n = 0; n < NumLinks; n++) begin
        m_mode[n] = ModeOff;
        m_oor[n]  = 1'b0;
        new_run(n, kc + 1);
        s_arrival[n][s] = -1;
        s_confirmed[n][s] = 1'b0;
        r_arrival[n][s] = -1;
        r_confirmed[n][s] = 1'b0;
        r_errored[n][s] = 1'b1;
        r_confirms[n][s] = 1'b0;
        r_start[n][s] = kc + 1;
        m_follow[n][s] = -1;
      end
      m_oor_row[s] = '0;
      m_restart = '0;
      m_drop = '0;
      ra_phase = RaIdle;
      ra_quiet_from = -1;
      return;
    end
    realign_begin(kc);
    no_oos = (ra_phase == RaPending && kc == ra_start);
    if (!h_trig[s] && !h_reset[sp]) begin
      for (int n = 0; n < NumLinks; n++) begin
        if (h_enable[sp][n] && !h_enable[s][n] && m_mode[n] != ModeOff) begin
          m_mode[n] = ModeDisableWindow;
          m_window_end[n] = kc + pipe + Slack;
          m_oor[n] = 1'b0;
        end
        if (!h_enable[sp][n] && h_enable[s][n] && m_mode[n] == ModeDisabled) begin
          m_delay_old[n] = -1;
          m_enable_k[n]  = kc;
          start_search(n, kc);
          m_restart[n] = 1'b1;
        end
      end
    end
    // a Resync in R acts in R + 1 on every link out of range when R + 1 begins, whose run then
    // starts with the word entering in R + 2
    if (h_resync[mod(kc-1, HistDepth)]) begin
      for (int n = 0; n < NumLinks; n++) begin
        if (m_mode[n] == ModeSearch && m_oor[n]) begin
          m_oor[n]  = 1'b0;
          m_drop[n] = 1'b1;
        end
      end
    end
    for (int n = 0; n < NumLinks; n++) track_word(n, kc, ra_restart_all || m_restart[n], m_drop[n]);
    ra_restart_all = 1'b0;
    m_restart = '0;
    m_drop = '0;
    realign_end(kc);
    quiet = ra_quiet_from >= 0 && kc >= ra_quiet_from && (ra_quiet_to < 0 || kc <= ra_quiet_to);
    if (o_strobes[s] != 1 && !h_reset[mod(kc-2, HistDepth)])
      fail($sformatf("k %0d: %0d row strobes in one crossing", kc, o_strobes[s]));
    if (o_strobes[s] == 1 && !h_reset[mod(kc-2, HistDepth)]) begin
      if (bx_lag < 0) begin
        bx_lag = mod(int'(o_bx[s]) - int'(i_bx[s]), m_orbit);
        $display("  %s: row bx runs %0d crossings after the driven bx", test_name, bx_lag);
      end else if (mod(int'(o_bx[s]) - int'(i_bx[s]), m_orbit) != bx_lag)
        fail($sformatf(
             "k %0d: row bx %0d, driven bx %0d, lag learned %0d", kc, o_bx[s], i_bx[s], bx_lag));
    end
    if (o_disc[s] && apply_k >= 0 && kc >= apply_k - 1 && kc <= apply_k + Slack) begin
      disc_apply++;
      note($sformatf(
           "offset %0d applied at k %0d, discontinuity row at k %0d", apply_new, apply_k, kc));
      switch_offset(apply_new);
      apply_k = -1;
    end else if (o_disc[s]) begin
      disc_count++;
      if (m_trig_k < 0 || kc < m_trig_k || (al_k >= m_trig_k && kc > al_k + 120)) disc_outside++;
    end else if (apply_k >= 0 && kc > apply_k + Slack) begin
      fail($sformatf(
           "k %0d: no discontinuity row within %0d crossings of the offset apply at %0d",
           kc,
           Slack,
           apply_k
           ));
      switch_offset(apply_new);
      apply_k = -1;
    end
    if (h_clear_all[s]) begin
      for (int n = 0; n < NumLinks; n++) h_counter_clear[s][n] = '1;
    end
    for (int n = 0; n < NumLinks; n++) begin
      if (h_counter_clear[s][n][AlignCntErrored]) begin
        cleared_err += m_cnt_err[n];
        m_cnt_err[n] = 0;
      end
      if (h_counter_clear[s][n][AlignCntOutOfSync]) begin
        cleared_oos += m_cnt_oos[n];
        m_cnt_oos[n] = 0;
      end
      if (h_counter_clear[s][n][AlignCntReadmit]) begin
        m_cnt_readmit[n] = 0;
        m_cnt_admit[n]   = 0;
      end
      if (h_counter_clear[s][n][AlignCntBc0Misplaced]) begin
        m_cnt_misplaced[n] = 0;
        m_cnt_missing[n]   = 0;
      end
    end
    for (int n = 0; n < NumLinks; n++) begin
      got = o_row[s][n];
      if (n == trace_link && kc >= trace_from && kc <= trace_to)
        $display(
            "  trace k %0d link %0d mode %s delay %0d got %s in %08x flags %05b %s oor %0d/%0d",
            kc,
            n,
            m_mode[n].name(),
            m_delay[n],
            word_str(
                got
            ),
            h_word[n][s].stub,
            h_word[n][s][37:33],
            run_str(
                n, kc
            ),
            m_oor[n],
            o_out_of_range[s][n]
        );
      case (m_mode[n])
        ModeOff: ;
        ModeDisabled, ModeRealignPending: begin
          if (!is_masked(got))
            fail($sformatf(
                 "k %0d link %0d delivered %s while it must be masked (%s)",
                 kc,
                 n,
                 word_str(
                     got
                 ),
                 m_mode[n] == ModeDisabled ? "disabled" : "realign-all not finished"
                 ));
          else check_masked(n, kc, got);
        end
        ModeDisableWindow: begin
          if (kc >= m_window_end[n]) m_mode[n] = ModeDisabled;
          if (is_masked(got)) check_masked(n, kc, got);
          else if (m_mode[n] == ModeDisabled)
            fail($sformatf("k %0d link %0d disabled but delivered %s", kc, n, word_str(got)));
          else begin
            aligned_word_t e;
            bit err;
            int a;
            rx_stub_t w;
            expect_word(n, kc, m_delay[n], e, err, a, w);
            if (got != e)
              fail($sformatf(
                   "k %0d link %0d being disabled: expected %s or masked, got %s",
                   kc,
                   n,
                   word_str(
                       e
                   ),
                   word_str(
                       got
                   )
                   ));
            else if (e.status == StatusErrored) m_cnt_err[n]++;
          end
        end
        ModeAdmit: begin
          if (kc <= al_k) begin
            if (!is_masked(got))
              fail($sformatf(
                   "k %0d link %0d delivered %s before the row of %0d, the first after admission",
                   kc,
                   n,
                   word_str(
                       got
                   ),
                   al_k + 1
                   ));
            check_masked(n, kc, got);
          end else if (is_masked(got)) begin
            if (kc == al_k + 1)
              fail($sformatf("k %0d link %0d masked in the first row after its admission", kc, n));
            check_masked(n, kc, got);
          end else begin
            m_mode[n] = ModeAligned;
            m_cnt_admit[n]++;
            reset_link_counts(n);
            step_aligned(n, kc, got, 1'b0);
          end
        end
        ModeSearch: step_search(n, kc, got);
        ModeAligned: step_aligned(n, kc, got, no_oos);
        default: ;
      endcase
      // out of range from the crossing of the verdict, masked again from the crossing whose
      // word takes the confirmation away or ends the run
      if (m_mode[n] == ModeSearch && !quiet && !m_oor[n]) begin
        if (verdict(n, kc) == VerdictOutOfRange) begin
          m_oor[n] = 1'b1;
          m_cnt_oor[n]++;
          m_pulse_row[s] = 1'b1;
        end
      end
      if (m_oor[n] && !r_confirmed[n][s]) begin
        m_oor[n] = 1'b0;
        m_oor_lost[n] = kc;
      end
      m_oor_row[s][n] = m_oor[n];
      // a link declared out of sync in kc already follows its arrival in kc
      if (m_mode[n] == ModeAligned) m_follow[n][s] = m_arrival[n];
      else if (s_arrival[n][s] >= 0) m_follow[n][s] = mod(s_arrival[n][s], h_orbit[s]);
      else m_follow[n][s] = m_follow[n][sp];
      if (n == watch_link && (got.status == StatusValid || got.status == StatusEmpty) &&
          got.stub != h_word[n][mod(
              kc-watch_delay, HistDepth
          )].stub) begin
        watch_wrong++;
        if (watch_wrong == 1)
          fail($sformatf(
               "k %0d link %0d delivered %s, the word entering %0d crossings before is %08x",
               kc,
               n,
               word_str(
                   got
               ),
               watch_delay,
               h_word[n][mod(
                   kc-watch_delay, HistDepth
               )].stub
               ));
      end
    end
    compare_ranges(kc, quiet);
  endfunction

  function automatic void run_checker(int upto);
    while (m_next <= upto) begin
      check_crossing(m_next);
      m_next++;
    end
  endfunction

  // learn the constant pipeline part from the first aligned BC0 row
  function automatic void learn_pipe(int kc);
    int s;
    int found;
    aligned_word_t got;
    s = mod(kc, HistDepth);
    for (int n = 0; n < NumLinks; n++) begin
      got = o_row[s][n];
      if (!al_span[n] || is_masked(got) || got.status == StatusErrored || !got.stub[StubBc0Bit])
        continue;
      found = -1;
      for (int lag = 0; lag <= 8 && found < 0; lag++) begin
        if (h_word[n][mod(kc-al_auto[n]-al_offset-lag, HistDepth)].stub == got.stub) found = lag;
      end
      if (found < 0) begin
        fail($sformatf(
             "k %0d link %0d: BC0 row %s matches no input word at its delay", kc, n, word_str(got)
             ));
        continue;
      end
      if (!pipe_seen) begin
        pipe_seen = 1'b1;
        $display("  %s: BC0 row of crossing %0d link %0d lags its delay by %0d crossings",
                 test_name, kc, n, found);
      end
      if (found != pipe) begin
        fail($sformatf("k %0d link %0d: BC0 row gives pipeline %0d, learned %0d", kc, n, found, pipe
             ));
      end
    end
  endfunction

  // per crossing: record what the design did, then drive the next crossing

  function automatic void end_crossing(int k);
    int s;
    s = mod(k, HistDepth);
    if (o_ecc_single[s]) p_ecc_single++;
    if (o_ecc_double[s]) p_ecc_double++;
    if (!pipe_seen && al_valid && k - 1 >= al_k) learn_pipe(k - 1);
    run_checker(k - CheckLag);
  endfunction

  function automatic void begin_crossing(int k, output bit rst_now, output bit stretch);
    int s;
    rx_stub_t w;
    s = mod(k, HistDepth);
    if (req_reset) begin
      reset_left = ResetXings;
      req_reset  = 1'b0;
    end
    if (hold_reset && reset_left < 2) reset_left = 2;
    rst_now = (reset_left > 0);
    if (rst_now) reset_left--;
    h_reset[s] = rst_now;
    h_trig_kind[s] = TrigNone;
    if (!rst_now && prev_reset) begin
      k_release = k;
      h_trig_kind[s] = TrigReset;
    end else if (!rst_now && req_rephase) h_trig_kind[s] = TrigRephase;
    else if (!rst_now && req_realign) h_trig_kind[s] = TrigCommand;
    h_trig[s] = h_trig_kind[s] != TrigNone;
    prev_reset = rst_now;
    h_timeout[s] = c_timeout;
    h_orbit[s] = c_orbit;
    h_resync[s] = req_resync && !rst_now;
    stretch = req_rephase;
    h_enable[s] = c_enable;
    h_guard[s] = c_guard;
    o_strobes[s] = 0;
    o_disc[s] = 1'b0;
    o_ecc_single[s] = 1'b0;
    o_ecc_double[s] = 1'b0;
    o_oor_pulse[s] = 1'b0;
    o_out_of_range[s] = '0;
    o_state_range[s] = '0;
    o_done[s] = 1'b0;
    h_clear_all[s] = req_clear && !rst_now;
    h_counter_clear[s] = rst_now ? '0 : req_counter_clear;
    if (apply_armed) begin
      apply_armed = 1'b0;
      c_offset = apply_value;
      apply_new = apply_value;
      apply_k = k;
    end
    for (int n = 0; n < NumLinks; n++) begin
      o_row[s][n].status = StatusMasked;
      o_row[s][n].stub   = '0;
    end
    i_bx[s] = BxW'(mod(k - k_release, c_orbit));
    for (int n = 0; n < NumLinks; n++) begin
      if (g_rq_seen[n] && g_restart_left[n] < RestartXings) g_restart_left[n] = RestartXings;
      g_rq_seen[n] = 1'b0;
      w = gen_word(n, rst_now);
      h_word[n][s] = w;
      h_locked[s][n] = !rst_now && !g_hold[n] && g_mode[n] != GenDead && !w.restart;
      if (word_clean(w) && w.stub[StubBc0Bit]) g_bc0_last[n] = k;
      h_bc0_last[n][s] = g_bc0_last[n];
      h_stim_clean[n][s] = g_stim_clean[n];
      h_timing_k[n][s] = g_timing_k[n];
      h_timing_shift[n][s] = g_timing_shift[n];
    end
  endfunction

  rx_stub_t [NumLinks-1:0] nx_word;
  logic [NumLinks-1:0] nx_locked;
  bit stretched;
  bit rephase_due;
  bit resync_due;

  always @(posedge clk) begin
    bit rst_now;
    bit stretch;
    int s;
    cycles++;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycles);
    if (k_cur >= 0 && rst_n) begin
      // a row comes after the tick of the crossing it belongs to
      s = mod(k_row, HistDepth);
      if (aligned.strobe) begin
        o_row[s] = aligned.row;
        o_strobes[s]++;
        o_bx[s] = aligned.bx;
      end
      if (aligned.discontinuity) o_disc[s] = 1'b1;
      for (int n = 0; n < NumLinks; n++) begin
        if (rx.restart_req[n]) begin
          if (!g_rq_seen[n]) g_rq_count[n]++;
          g_rq_seen[n] = 1'b1;
        end
      end
      // an event pulse comes in the tick cycle of its row's crossing
      if (out_of_range) begin
        if (dut.tick) o_oor_pulse[mod(k_cur, HistDepth)] = 1'b1;
        else o_oor_pulse[s] = 1'b1;
        p_oor++;
      end
      if (out_of_sync) p_oos++;
      if (link_error) p_err++;
      if (align_timeout) p_timeout++;
      if (ecc_single) o_ecc_single[mod(k_cur, HistDepth)] = 1'b1;
      if (ecc_double) o_ecc_double[mod(k_cur, HistDepth)] = 1'b1;
      if (seu) p_seu++;
    end
    if (dut.tick) k_row = k_cur;
    if (cycles_left > 1) begin
      // the aligner's statuses of a crossing read from the first cycle of the next
      if (first_cycle && k_cur > 0) begin
        s = mod(k_cur - 1, HistDepth);
        o_out_of_range[s] = stat.out_of_range;
        for (int n = 0; n < NumLinks; n++)
        o_state_range[s][n] = stat.link_state[n] == 2'(StOutOfRange);
        o_done[s] = stat.done && stat.state == 2'd2;
      end
      // as the timing unit does: phase 0 in the middle cycle of a stretched crossing, and the
      // re-phase pulse in its third cycle
      timing.phase   <= !(stretched && cycles_left == 3);
      timing.rephase <= rephase_due && cycles_left == 2;
      // a Resync comes in the second cycle of its crossing, with the decoded command
      timing.resync  <= resync_due && first_cycle;
      first_cycle = 1'b0;
      cycles_left--;
      timing.xing <= 1'b0;
      cfg.realign <= 1'b0;
      cfg.clear_counters <= 1'b0;
      stat.counter_clear <= '0;
      // the shadow apply comes in the phase-1 cycle before the new value is active
      timing.apply_shadow <= req_apply;
      if (req_apply) apply_armed = 1'b1;
      req_apply = 1'b0;
    end else begin
      if (k_cur >= 0) end_crossing(k_cur);
      k_cur++;
      begin_crossing(k_cur, rst_now, stretch);
      for (int n = 0; n < NumLinks; n++) begin
        nx_word[n]   = h_word[n][mod(k_cur, HistDepth)];
        nx_locked[n] = h_locked[mod(k_cur, HistDepth)][n];
      end
      cycles_left = stretch ? 3 : 2;
      first_cycle = 1'b1;
      stretched   = stretch;
      rephase_due = req_rephase;
      resync_due  = req_resync;
      // reset ends a strobe period before crossing 0, which starts at the strobe after the one
      // that sets the phase
      rst_n <= !rst_now || reset_left == 0;
      timing.phase <= 1'b0;
      timing.xing <= !rst_now || reset_left > 0;
      timing.bx <= i_bx[mod(k_cur, HistDepth)];
      timing.resync <= 1'b0;
      timing.rephase <= 1'b0;
      cfg.realign <= req_realign;
      cfg.clear_counters <= req_clear;
      stat.counter_clear <= req_counter_clear;
      timing.apply_shadow <= 1'b0;
      cfg.link_enable <= c_enable;
      cfg.orbit <= BxW'(c_orbit);
      cfg.global_offset <= GlobalOffsetW'(c_offset);
      cfg.guard <= AlignGuardW'(c_guard);
      cfg.err_consecutive <= 8'(c_consecutive);
      cfg.err_in_span <= 8'(c_in_span);
      cfg.align_timeout <= 16'(c_timeout);
      rx.word <= nx_word;
      rx.locked <= nx_locked;
      req_resync = 1'b0;
      req_rephase = 1'b0;
      req_realign = 1'b0;
      req_clear = 1'b0;
      req_counter_clear = '0;
      serve_check();
      ->ev_xing;
    end
  end

  `include "tb_cfg_reset.svh"

  // fixed inputs of no concern to the aligner
  initial begin
    timing.l1a = 1'b0;
    timing.evt = '0;
    timing.bc0 = 1'b0;
    timing.bcr = 1'b0;
    timing.ecr = 1'b0;
    timing.test_pulse = 1'b0;
    cfg_reset_values();
    cfg.prbs_enable = '0;
    cfg.guard = AlignGuardW'(c_guard);
    pattern.row = '0;
    pattern.replace = '0;
  end

  // test helpers

  // the checks run from the clocked process, so their code exists once
  task automatic request_check(check_e kind, string what, int state[NumLinks]);
    chk_kind  = kind;
    chk_what  = what;
    chk_state = state;
    @(ev_xing);
  endtask

  task automatic check_counters(string what);
    int unused[NumLinks];
    all_states(unused, 0);
    request_check(CheckCounters, what, unused);
  endtask

  function automatic void serve_check();
    case (chk_kind)
      CheckStates: check_states(chk_what, chk_state);
      CheckCounters: compare_counters(chk_what);
      CheckEnd: end_checks();
      default: ;
    endcase
    chk_kind = CheckNone;
  endfunction

  task automatic xings(int count);
    repeat (count) @(ev_xing);
  endtask

  function automatic void clear_test_counts();
    p_oos = 0;
    p_err = 0;
    p_timeout = 0;
    p_oor = 0;
    p_oor_xings = 0;
    d_pulse_k = -1;
    watch_link = -1;
    watch_wrong = 0;
    p_ecc_single = 0;
    p_ecc_double = 0;
    ecc_allowed = 1'b0;
    ecc_flip_k = -1;
    ecc_seen = 0;
    disc_apply = 0;
    cleared_oos = 0;
    cleared_err = 0;
    apply_k = -1;
    p_seu = 0;
    disc_count = 0;
    disc_outside = 0;
    al_tests = 0;
    for (int n = 0; n < NumLinks; n++) begin
      m_cnt_err[n] = 0;
      m_cnt_oos[n] = 0;
      m_cnt_readmit[n] = 0;
      m_cnt_admit[n] = 0;
      m_cnt_misplaced[n] = 0;
      m_cnt_missing[n] = 0;
      m_cnt_oor[n] = 0;
      d_oor_rise[n] = -1;
      d_oor_fall[n] = -1;
      d_oor_count[n] = 0;
      m_oor_lost[n] = -1;
      m_diverged[n] = 1'b0;
      g_rq_count[n] = 0;
      m_readmit_time[n] = -1;
      m_last_readmit[n] = -1;
      m_enable_k[n] = -1;
    end
    ref_bx_seen = -1;
  endfunction

  task automatic begin_test(string name, longint unsigned seed);
    test_name  = name;
    test_fail  = 0;
    watch_link = -1;
    phase_fail = 0;
    rng_state  = seed ^ 64'h9E37_79B9_7F4A_7C15;
    for (int n = 0; n < NumLinks; n++) begin
      g_mode[n] = GenNormal;
      g_hold[n] = 1'b0;
      g_rate[n] = 0;
      g_os_flags[n] = '0;
      g_os_xor[n] = '0;
    end
    c_enable = '1;
    c_orbit = 200;
    c_offset = 0;
    c_consecutive = 8;
    c_in_span = 16;
    c_timeout = 2000;
    c_guard = 2;
    g_search_kinds = 1'b0;
    req_apply = 1'b0;
    apply_armed = 1'b0;
    $display("test %s", name);
  endtask

  // reset the design with link n's BC0 arriving at arrival[n] of the design's counter
  task automatic start_epoch(int arrival[NumLinks]);
    int k_rel;
    k_rel = k_cur + 1 + ResetXings;
    for (int n = 0; n < NumLinks; n++) begin
      g_lc[n] = mod(k_cur + 1 - k_rel - (arrival[n] - delta), c_orbit);
      g_stim_clean[n] = k_rel;
      g_restart_left[n] = 0;
    end
    req_reset  = 1'b1;
    hold_reset = 1'b0;
    al_valid   = 1'b0;
    while (k_cur < k_rel) @(ev_xing);
    clear_test_counts();
  endtask

  function automatic logic [NumLinks-1:0] model_aligned();
    logic [NumLinks-1:0] mask;
    for (int n = 0; n < NumLinks; n++) mask[n] = (m_mode[n] == ModeAligned);
    return mask;
  endfunction

  task automatic wait_aligned(logic [NumLinks-1:0] mask, int limit, string what);
    int start;
    start = k_cur;
    while ((model_aligned() & mask) != mask && k_cur - start < limit) @(ev_xing);
    if ((model_aligned() & mask) != mask)
      fail($sformatf(
           "%s: links %04x not aligned within %0d crossings (aligned %04x)",
           what,
           mask,
           limit,
           model_aligned()
           ));
    else note($sformatf("%s: links %04x aligned after %0d crossings", what, mask, k_cur - start));
  endtask

  task automatic wait_readmit(int n, int earlier, int limit, string what);
    int start;
    start = k_cur;
    while (!(m_cnt_readmit[n] > earlier && m_mode[n] == ModeAligned) && k_cur - start < limit)
      @(ev_xing);
    if (m_cnt_readmit[n] > earlier && m_mode[n] == ModeAligned)
      note($sformatf(
           "%s: link %0d readmitted %0d crossings after readable data began",
           what,
           n,
           m_readmit_time[n]
           ));
    else fail($sformatf("%s: link %0d not readmitted within %0d crossings", what, n, limit));
  endtask

  // wait until link n's next word carries link crossing lc
  task automatic wait_lc(int n, int lc);
    while (g_lc[n] != lc) @(ev_xing);
  endtask

  // the first crossing from crossing first on in which a clean word of link n with the marker enters
  task automatic wait_marker(int n, int first, output int marker_k);
    rx_stub_t w;
    marker_k = -1;
    for (int k = first; marker_k < 0; k++) begin
      while (k > k_cur) @(ev_xing);
      w = h_word[n][mod(k, HistDepth)];
      if (word_clean(w) && w.stub[StubBc0Bit]) marker_k = k;
    end
  endtask

  // the first row with link n is the row after crossing x
  function automatic void expect_readmit_at(int n, int x, string what);
    if (m_cnt_readmit[n] == 0)
      fail($sformatf("link %0d never readmitted, expected in crossing %0d", n, x));
    else if (m_last_readmit[n] - 1 != x)
      fail($sformatf(
           "link %0d readmitted in crossing %0d, expected in %0d (%s)",
           n,
           m_last_readmit[n] - 1,
           x,
           what
           ));
  endfunction

  task automatic inject(int n, int lc, logic [4:0] flags, stub_t flip);
    wait_lc(n, lc);
    g_os_flags[n] = flags;
    g_os_xor[n]   = flip;
    @(ev_xing);
    g_stim_clean[n] = k_cur + 1;
  endtask

  task automatic inject_run(int n, int lc, int length, logic [4:0] flags);
    wait_lc(n, lc);
    for (int i = 0; i < length; i++) begin
      g_os_flags[n] = flags;
      @(ev_xing);
    end
    g_stim_clean[n] = k_cur + 1;
  endtask

  // the transmitter's stream moves by shift crossings, positive later
  task automatic tx_slip(int n, int shift);
    g_lc[n] = mod(g_lc[n] - shift, c_orbit);
    g_stim_clean[n] = k_cur + 1;
    g_timing_k[n] = k_cur + 1;
    g_timing_shift[n] = shift;
  endtask

  // the receiver restarts its FIFO and comes back shift crossings later
  task automatic relock(int n, int shift, int length);
    g_restart_left[n] = length;
    g_lc[n] = mod(g_lc[n] - shift, c_orbit);
    g_timing_k[n] = k_cur + 1;
    g_timing_shift[n] = shift;
  endtask

  // one upset in every word of link EccLink's delay line, between two core edges
  task automatic flip_delay_line(int bit_a, int bit_b);
    @(negedge clk);
    for (int addr = 0; addr < DelayDepth; addr++) begin
      dut.g_link[EccLink].u_lane.u_ram.gen_tile[0].gen_macro.u_macro.flip_bit(addr, bit_a);
      if (bit_b >= 0)
        dut.g_link[EccLink].u_lane.u_ram.gen_tile[0].gen_macro.u_macro.flip_bit(addr, bit_b);
    end
  endtask

  task automatic clear_counters(logic [NumLinks-1:0][AlignCountersPerLink-1:0] mask);
    req_counter_clear = mask;
    @(ev_xing);
  endtask

  task automatic apply_offset(int offset);
    req_apply   = 1'b1;
    apply_value = offset;
    @(ev_xing);
  endtask

  // wait until the row leaving the delay line is at aligned crossing value
  task automatic wait_aligned_crossing(int value);
    while (mod(k_cur - pipe - m_ref - m_offset, m_orbit) != value) @(ev_xing);
  endtask

  task automatic pulse_resync();
    req_resync = 1'b1;
    @(ev_xing);
  endtask

  task automatic pulse_realign();
    req_realign = 1'b1;
    @(ev_xing);
  endtask

  function automatic int design_counter_now();
    return mod(k_cur - k_release + delta, c_orbit);
  endfunction

  task automatic wait_counter(int value);
    while (design_counter_now() != value) @(ev_xing);
  endtask

  // compare status outputs with the model
  task automatic expect_states(string what, int state[NumLinks]);
    xings(CheckLag + 2);
    request_check(CheckStates, what, state);
  endtask

  function automatic void check_states(string what, int state[NumLinks]);
    int ref_link;
    if (stat.state != 2'd2 || !stat.done)
      fail($sformatf("%s: state %0d done %0d", what, stat.state, stat.done));
    if (stat.timeout != rl_timeout)
      fail($sformatf("%s: timeout status %0d, expected %0d", what, stat.timeout, rl_timeout));
    ref_link = -1;
    for (int n = 0; n < NumLinks; n++) begin
      if (stat.link_state[n] != 2'(state[n]))
        fail($sformatf("%s: link %0d state %0d, expected %0d", what, n, stat.link_state[n], state[n]
             ));
      if (stat.masked[n] != (state[n] != StAligned))
        fail($sformatf(
             "%s: link %0d masked %0d, expected %0d", what, n, stat.masked[n], state[n] != StAligned
             ));
      if (stat.out_of_range[n] != (state[n] == StOutOfRange))
        fail($sformatf("%s: link %0d out_of_range %0d", what, n, stat.out_of_range[n]));
      if ((state[n] == StAligned) != (m_mode[n] == ModeAligned))
        fail($sformatf(
             "%s: link %0d model mode %s, expected state %0d", what, n, m_mode[n].name(), state[n]
             ));
      if (state[n] == StAligned && m_mode[n] == ModeAligned) begin
        if (int'(stat.delay[n]) != m_delay[n])
          fail($sformatf(
               "%s: link %0d total delay %0d, expected %0d", what, n, stat.delay[n], m_delay[n]));
        if (mod(
                int'(stat.reference_arrival) - int'(stat.arrival[n]), m_orbit
            ) != m_delay[n] - m_offset)
          fail($sformatf(
               "%s: link %0d reference %0d less arrival %0d is not its automatic delay %0d",
               what,
               n,
               stat.reference_arrival,
               stat.arrival[n],
               m_delay[n] - m_offset
               ));
        if (ref_link < 0) ref_link = n;
        else if (mod(
                int'(stat.arrival[n]) - int'(stat.arrival[ref_link]), m_orbit
            ) != mod(
                g_bc0_last[n] - g_bc0_last[ref_link], m_orbit
            ))
          fail($sformatf(
               "%s: arrivals of links %0d and %0d are %0d and %0d, input BC0 distance is %0d",
               what,
               ref_link,
               n,
               stat.arrival[ref_link],
               stat.arrival[n],
               mod(
                   g_bc0_last[n] - g_bc0_last[ref_link], m_orbit
               )
               ));
      end
      if (state[n] == StOutOfRange && mod(
              int'(stat.reference_arrival) - int'(stat.arrival[n]), m_orbit
          ) <= AlignSkewMax + m_guard)
        fail($sformatf(
             "%s: link %0d out of range but reference %0d less arrival %0d is in range",
             what,
             n,
             stat.reference_arrival,
             stat.arrival[n]
             ));
    end
    if (ref_bx_seen >= 0 && int'(stat.reference_bx) != ref_bx_seen)
      fail($sformatf(
           "%s: reference_bx %0d, row of aligned crossing 0 carries bx %0d",
           what,
           stat.reference_bx,
           ref_bx_seen
           ));
  endfunction

  function automatic void compare_counters(string what);
    for (int n = 0; n < NumLinks; n++) begin
      // a link whose output already disagreed has no model count to compare
      if (m_diverged[n]) continue;
      if (int'(stat.counter[n][AlignCntErrored]) != m_cnt_err[n])
        fail($sformatf(
             "%s: link %0d errored-word counter %0d, model %0d",
             what,
             n,
             stat.counter[n][AlignCntErrored],
             m_cnt_err[n]
             ));
      if (int'(stat.counter[n][AlignCntOutOfSync]) != m_cnt_oos[n])
        fail($sformatf(
             "%s: link %0d out-of-sync counter %0d, model %0d",
             what,
             n,
             stat.counter[n][AlignCntOutOfSync],
             m_cnt_oos[n]
             ));
      if (int'(stat.counter[n][AlignCntReadmit]) != m_cnt_readmit[n] &&
          int'(stat.counter[n][AlignCntReadmit]) != m_cnt_readmit[n] + m_cnt_admit[n])
        fail($sformatf(
             "%s: link %0d readmission counter %0d, model %0d readmissions and %0d admissions",
             what,
             n,
             stat.counter[n][AlignCntReadmit],
             m_cnt_readmit[n],
             m_cnt_admit[n]
             ));
      if (int'(stat.counter[n][AlignCntBc0Misplaced]) != m_cnt_misplaced[n] &&
          int'(stat.counter[n][AlignCntBc0Misplaced]) != m_cnt_misplaced[n] + m_cnt_missing[n])
        fail($sformatf(
             "%s: link %0d misplaced-BC0 counter %0d, model %0d misplaced and %0d missing",
             what,
             n,
             stat.counter[n][AlignCntBc0Misplaced],
             m_cnt_misplaced[n],
             m_cnt_missing[n]
             ));
    end
  endfunction

  task automatic end_test();
    int unused[NumLinks];
    xings(CheckLag + 4);
    all_states(unused, 0);
    request_check(CheckEnd, "", unused);
    hold_reset = 1'b1;
    xings(2);
    if (test_fail == 0) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d failures)", test_name, test_fail);
    end
  endtask

  function automatic void end_checks();
    int oos_total;
    int err_total;
    bit diverged;
    if (!pipe_seen) fail("no aligned BC0 row to check the row timing on");
    if (watch_wrong > 1)
      fail($sformatf(
           "%0d clean words of another crossing in all on link %0d", watch_wrong, watch_link));
    oos_total = cleared_oos;
    err_total = cleared_err;
    diverged  = 1'b0;
    for (int n = 0; n < NumLinks; n++) begin
      oos_total += m_cnt_oos[n];
      err_total += m_cnt_err[n];
      if (m_diverged[n]) diverged = 1'b1;
    end
    compare_counters("at the end");
    if (!diverged) begin
      if ((oos_total > 0) != (p_oos > 0))
        fail($sformatf(
             "out_of_sync_o pulsed %0d cycles, model has %0d declarations", p_oos, oos_total));
      if ((err_total > 0) != (p_err > 0))
        fail($sformatf(
             "link_error_o pulsed %0d cycles, model has %0d errored words", p_err, err_total));
    end
    if (disc_count < al_tests)
      fail($sformatf("%0d discontinuity pulses for %0d realign-alls", disc_count, al_tests));
    if (!ecc_allowed && (p_ecc_single != 0 || p_ecc_double != 0))
      fail(
          $sformatf(
          "ecc alarms in %0d and %0d crossings with no delay-line upset", p_ecc_single, p_ecc_double
          ));
    if (p_seu != 0) fail($sformatf("seu alarm %0d cycles", p_seu));
    if (apply_k >= 0) fail("offset apply never reached the checked rows");
    if (disc_outside != 0)
      fail($sformatf("%0d discontinuity pulses outside a realign-all", disc_outside));
    for (int n = 0; n < NumLinks; n++)
    if (g_rq_count[n] != 0)
      note($sformatf("link %0d: %0d FIFO restart requests", n, g_rq_count[n]));
  endfunction

  function automatic void all_states(output int state[NumLinks], input int value);
    for (int n = 0; n < NumLinks; n++) state[n] = value;
  endfunction

  function automatic void spread(output int arrival[NumLinks], input int base, input int width);
    for (int n = 0; n < NumLinks; n++) arrival[n] = mod(base + rnd_below(width + 1), c_orbit);
  endfunction

  // the link whose automatic delay is the guard
  function automatic int latest_link();
    for (int n = 0; n < NumLinks; n++)
    if (m_mode[n] == ModeAligned && m_delay[n] - m_offset == m_guard) return n;
    return 0;
  endfunction

  // tests

  task automatic t_align_basic();
    int arrival[NumLinks];
    int state  [NumLinks];
    begin_test("align_basic", 1);
    spread(arrival, 70, 60);
    arrival[3]  = 70;
    arrival[11] = 130;
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "first alignment");
    if (!delta_known && m_mode[3] == ModeAligned) begin
      delta = mod(int'(stat.arrival[3]) - mod(g_bc0_last[3] - k_release, c_orbit), c_orbit);
      delta_known = 1'b1;
      note($sformatf("arrival counter offset %0d", delta));
    end
    xings(3 * c_orbit);
    all_states(state, StAligned);
    expect_states("steady", state);
    if (int'(stat.arrival[3]) != 70 || int'(stat.arrival[11]) != 130)
      fail($sformatf("arrivals %0d and %0d, placed at 70 and 130", stat.arrival[3], stat.arrival[11]
           ));
    end_test();
  endtask

  task automatic t_wrap_short();
    int arrival[NumLinks];
    int state  [NumLinks];
    begin_test("wrap_orbit_128", 2);
    c_orbit  = 128;
    c_offset = 5;
    spread(arrival, 100, 31);
    arrival[0] = 124;
    arrival[1] = 3;
    arrival[2] = 100;
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment across the orbit boundary");
    if (int'(stat.arrival[0]) != 124 || int'(stat.arrival[1]) != 3)
      fail($sformatf(
           "arrivals placed at 124 and 3 read %0d and %0d", stat.arrival[0], stat.arrival[1]));
    if (m_mode[2] == ModeAligned && m_delay[2] != 33 + 5)
      fail($sformatf("link 2 model delay %0d", m_delay[2]));
    xings(3 * c_orbit);
    all_states(state, StAligned);
    expect_states("steady", state);
    end_test();
  endtask

  task automatic t_orbit_odd();
    int arrival[NumLinks];
    int state  [NumLinks];
    begin_test("orbit_130_offset_31_guard_3", 14);
    c_orbit  = 130;
    c_offset = 31;
    c_guard  = 3;
    spread(arrival, 10, 63);
    arrival[0] = 10;
    arrival[1] = 73;
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment with a 63-crossing spread");
    xings(4 * c_orbit);
    all_states(state, StAligned);
    expect_states("steady", state);
    if (int'(stat.delay[0]) != AlignSkewMax + 3 + 31)
      fail($sformatf("link 0 total delay %0d", stat.delay[0]));
    end_test();
  endtask

  task automatic t_long_orbit();
    int arrival[NumLinks];
    int state  [NumLinks];
    int bad;
    begin_test("orbit_3564_boundary_far_link_random_errors", 3);
    c_orbit = OrbitDefault;
    c_timeout = 8000;
    bad = 7;
    spread(arrival, 3540, 54);
    arrival[0]   = 3560;
    arrival[1]   = 3;
    arrival[2]   = 3540;
    arrival[3]   = 30;
    arrival[bad] = 530;
    for (int n = 0; n < NumLinks; n++) g_hold[n] = 1'b1;
    start_epoch(arrival);
    // lock every link just before the far link's BC0, so it is seen first
    wait_counter(500);
    for (int n = 0; n < NumLinks; n++) g_hold[n] = 1'b0;
    wait_aligned(~(16'(1) << bad), 3 * c_orbit, "first alignment, far link seen first");
    all_states(state, StAligned);
    state[bad] = StOutOfRange;
    expect_states("after first alignment", state);
    if (int'(stat.arrival[0]) != 3560 || int'(stat.arrival[1]) != 3)
      fail($sformatf(
           "arrivals placed at 3560 and 3 read %0d and %0d", stat.arrival[0], stat.arrival[1]));
    if (int'(stat.reference_arrival) != 32)
      fail($sformatf("reference %0d, expected 32", stat.reference_arrival));
    // realign-all started where a good link is seen first
    wait_counter(3500);
    pulse_realign();
    xings(20);
    wait_aligned(~(16'(1) << bad), 3 * c_orbit, "realign-all, good link seen first");
    expect_states("after realign-all, good link first", state);
    if (int'(stat.reference_arrival) != 32)
      fail($sformatf("reference %0d, expected 32", stat.reference_arrival));
    // and once more with the far link seen first
    wait_counter(505);
    pulse_realign();
    xings(20);
    wait_aligned(~(16'(1) << bad), 3 * c_orbit, "realign-all, far link seen first");
    expect_states("after realign-all, far link first", state);
    if (int'(stat.reference_arrival) != 32)
      fail($sformatf("reference %0d, expected 32", stat.reference_arrival));
    // word errors at 1e-3 on four links
    g_rate[0]  = 1000;
    g_rate[1]  = 1000;
    g_rate[5]  = 1000;
    g_rate[12] = 1000;
    xings(4 * c_orbit);
    g_rate[0]  = 0;
    g_rate[1]  = 0;
    g_rate[5]  = 0;
    g_rate[12] = 0;
    xings(200);
    note($sformatf(
         "errored words on links 0 1 5 12: %0d %0d %0d %0d",
         m_cnt_err[0],
         m_cnt_err[1],
         m_cnt_err[5],
         m_cnt_err[12]
         ));
    if (m_cnt_err[0] + m_cnt_err[1] + m_cnt_err[5] + m_cnt_err[12] < 20)
      fail("too few errored words injected");
    expect_states("after 1e-3 errors", state);
    end_test();
  endtask

  task automatic t_word_checks();
    int arrival[NumLinks];
    int state[NumLinks];
    stub_t bc0_bit;
    begin_test("word_checks", 4);
    c_offset = 3;
    spread(arrival, 40, 50);
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    bc0_bit = stub_t'(1) << StubBc0Bit;
    inject(0, 17, 5'b00001, '0);
    inject(1, 40, 5'b00010, stub_t'(1) << StubOrder1Bit);
    inject(1, 90, 5'b00010, '0);
    inject(1, 120, 5'b00010, stub_t'(1) << StubOrder2Bit);
    inject(2, 33, 5'b00100, '0);
    inject(3, 50, 5'b00000, stub_t'(1) << StubBxLsbLo);
    inject(3, 51, 5'b00000, stub_t'(1) << StubBxLsbHi);
    // BC0 misplaced in one orbit, missing in the next: never out of sync
    inject(4, 77, 5'b00000, bc0_bit);
    inject(4, 0, 5'b00000, bc0_bit);
    // missing and present at two other crossings in one orbit: not the one-orbit rule
    inject(5, 0, 5'b00000, bc0_bit);
    inject(5, 60, 5'b00000, bc0_bit);
    inject(5, 61, 5'b00000, bc0_bit);
    // missing and present at exactly one other crossing: out of sync at the orbit end
    inject(9, 0, 5'b00000, bc0_bit);
    inject(9, 100, 5'b00000, bc0_bit);
    // FIFO restart and slip words: out of sync at once
    inject(6, 25, 5'b01000, '0);
    inject(8, 140, 5'b10000, '0);
    // three consecutive receiver errors
    inject_run(10, 70, 3, 5'b00001);
    // 15 errored crossings in one block stay below err_in_span 16, 16 in the next reach it
    wait_lc(11, 0);
    for (int i = 0; i < 15; i++) inject(11, 2 + 3 * i, 5'b00100, '0);
    for (int i = 0; i < 16; i++) inject(11, 66 + 3 * i, 5'b00100, '0);
    xings(3 * c_orbit);
    all_states(state, StAligned);
    expect_states("after every check", state);
    for (int n = 0; n < 12; n++)
      note($sformatf(
           "link %0d: %0d errored, %0d out of sync, readmitted %0d after readable data began",
           n,
           m_cnt_err[n],
           m_cnt_oos[n],
           m_readmit_time[n]
           ));
    if ((!m_diverged[6] && m_cnt_oos[6] != 1) || (!m_diverged[8] && m_cnt_oos[8] != 1) ||
        m_cnt_oos[9] != 1 ||
        m_cnt_oos[11] != 1)
      fail("stimulus did not produce the model's four out-of-sync cases");
    end_test();
  endtask

  task automatic t_consecutive();
    int arrival[NumLinks];
    int state  [NumLinks];
    begin_test("consecutive_threshold", 5);
    c_consecutive = 5;
    c_in_span = 40;
    spread(arrival, 20, 60);
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    inject_run(2, 20, 4, 5'b00001);
    inject_run(5, 20, 5, 5'b00001);
    inject_run(9, 20, 6, 5'b00001);
    // loss of signal on one link
    wait_lc(12, 30);
    g_mode[12] = GenDead;
    xings(30);
    g_mode[12] = GenNormal;
    g_stim_clean[12] = k_cur + 1;
    xings(3 * c_orbit);
    all_states(state, StAligned);
    expect_states("after threshold runs", state);
    if (m_cnt_oos[2] != 0 || m_cnt_oos[5] != 1 || m_cnt_oos[9] != 1 || m_cnt_oos[12] != 1)
      fail("stimulus did not produce the expected out-of-sync pattern");
    for (int n = 2; n <= 12; n++)
      if (m_cnt_oos[n] != 0)
        note($sformatf(
             "link %0d readmitted %0d crossings after readable data began", n, m_readmit_time[n]));
    end_test();
  endtask

  task automatic t_frozen();
    int arrival[NumLinks];
    int state[NumLinks];
    stub_t s;
    begin_test("frozen_transmitter", 6);
    spread(arrival, 60, 60);
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    s = make_stub(1);
    s[StubValidBit] = 1'b1;
    s[StubQualityHi:StubQualityLo] = '1;
    // 15 errored crossings end block 0, so the count must restart at crossing 64
    wait_lc(4, 44);
    g_frozen[4] = s;
    g_mode[4]   = GenFrozen;
    xings(150);
    wait_lc(4, 0);
    g_mode[4] = GenNormal;
    g_stim_clean[4] = k_cur + 1;
    wait_readmit(4, 0, 4 * c_orbit, "frozen transmitter");
    xings(c_orbit);
    all_states(state, StAligned);
    expect_states("after frozen transmitter", state);
    if (m_cnt_oos[4] != 1)
      fail($sformatf("model counts %0d out-of-sync declarations", m_cnt_oos[4]));
    note($sformatf(
         "link 4: %0d errored words, readmitted %0d after readable data began",
         m_cnt_err[4],
         m_readmit_time[4]
         ));
    end_test();
  endtask

  task automatic t_bc0_early();
    int arrival[NumLinks];
    int state[NumLinks];
    int earlier;
    begin_test("bc0_one_early", 7);
    c_consecutive = 255;
    c_in_span = 255;
    spread(arrival, 30, 60);
    arrival[6] = 40;
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    earlier = m_delay[6];
    wait_lc(6, 50);
    tx_slip(6, -1);
    wait_readmit(6, 0, 4 * c_orbit, "BC0 one crossing early");
    xings(c_orbit);
    all_states(state, StAligned);
    expect_states("after BC0 one crossing early", state);
    if (m_cnt_oos[6] != 1)
      fail($sformatf("model counts %0d out-of-sync declarations", m_cnt_oos[6]));
    if (m_delay[6] != earlier + 1)
      fail($sformatf("link 6 delay %0d, was %0d", m_delay[6], earlier));
    note($sformatf("link 6 out of sync at k %0d, slip at link crossing 50", m_oos_k[6]));
    end_test();
  endtask

  task automatic t_slips();
    int arrival[NumLinks];
    int state[NumLinks];
    int shifts[6] = '{1, -1, 4, -4, 5, -5};
    int link;
    begin_test("transmitter_and_fifo_slips", 8);
    spread(arrival, 20, 60);
    link = 3;
    arrival[link] = 40;
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    all_states(state, StAligned);
    foreach (shifts[i]) begin
      // just after the BC0 is the worst place for a slip by four
      wait_lc(link, (i % 2 == 0) ? 1 : 97);
      tx_slip(link, shifts[i]);
      wait_readmit(link, m_cnt_readmit[link], 4 * c_orbit, $sformatf("slip %0d", shifts[i]));
      xings(10);
    end
    // FIFO slip: flagged word, restart, stream one crossing later
    wait_lc(link, 120);
    g_os_flags[link] = 5'b10000;
    @(ev_xing);
    relock(link, 1, RestartXings);
    wait_readmit(link, m_cnt_readmit[link], 4 * c_orbit, "FIFO slip");
    expect_states("after slips", state);
    if (!m_diverged[link] && m_cnt_oos[link] != 7)
      fail($sformatf("model counts %0d out-of-sync declarations, expected 7", m_cnt_oos[link]));
    end_test();
  endtask

  task automatic t_relock_latest();
    int arrival[NumLinks];
    int state[NumLinks];
    int link;
    int reference;
    int steps[6] = '{1, -1, 2, -2, 3, -3};
    begin_test("relock_latest_link", 9);
    c_orbit  = 256;
    c_offset = 2;
    spread(arrival, 150, 50);
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    link = latest_link();
    reference = int'(stat.reference_arrival);
    note($sformatf("latest link %0d, reference %0d", link, reference));
    all_states(state, StAligned);
    foreach (steps[i]) begin
      int earlier;
      wait_lc(link, 100);
      earlier = m_cnt_readmit[link];
      relock(link, steps[i], 6);
      xings(10);
      if (steps[i] == 3) begin
        xings(3 * c_orbit);
        state[link] = StOutOfRange;
        expect_states("relock three crossings later", state);
        state[link] = StAligned;
      end else begin
        if (steps[i] == -3) pulse_resync();
        wait_readmit(link, earlier, 4 * c_orbit, $sformatf("relock %0d", steps[i]));
        xings(20);
        expect_states($sformatf("after relock %0d", steps[i]), state);
      end
      if (int'(stat.reference_arrival) != reference)
        fail($sformatf(
             "reference moved from %0d to %0d after relock %0d",
             reference,
             stat.reference_arrival,
             steps[i]
             ));
    end
    end_test();
  endtask

  task automatic t_disabled();
    int arrival[NumLinks];
    int state[NumLinks];
    int enable_k;
    int marker_k;
    begin_test("disabled_links", 10);
    spread(arrival, 50, 60);
    arrival[3] = 170;
    c_enable   = 16'hEFF7;
    g_mode[3]  = GenDead;
    g_mode[12] = GenDead;
    start_epoch(arrival);
    wait_aligned(16'hEFF7, 3 * c_orbit, "alignment with links 3 and 12 disabled");
    all_states(state, StAligned);
    state[3]  = StDisabled;
    state[12] = StDisabled;
    expect_states("links 3 and 12 disabled", state);
    if (stat.timeout) fail("timeout set with disabled links not locked");
    // disable an aligned link, then enable it again
    c_enable[7] = 1'b0;
    xings(2 * c_orbit);
    state[7] = StDisabled;
    expect_states("link 7 disabled", state);
    // the first row with an enabled link is that of b + orbit + 2, b its first marker from S on
    c_enable[7] = 1'b1;
    enable_k = k_cur + 1;
    xings(2);
    pulse_resync();
    wait_marker(7, enable_k, marker_k);
    wait_aligned(16'h0080, 3 * c_orbit, "link 7 enabled again");
    expect_readmit_at(7, marker_k + c_orbit + 1, "an orbit after its first marker");
    state[7] = StAligned;
    // link 3 comes up with its BC0 in range
    g_mode[3] = GenNormal;
    g_lc[3] = mod(g_lc[7], c_orbit);
    g_stim_clean[3] = k_cur + 1;
    c_enable[3] = 1'b1;
    enable_k = k_cur + 1;
    xings(4);
    pulse_resync();
    wait_marker(3, enable_k, marker_k);
    wait_aligned(16'h0008, 3 * c_orbit, "link 3 enabled");
    expect_readmit_at(3, marker_k + c_orbit + 1, "an orbit after its first marker");
    state[3] = StAligned;
    xings(c_orbit);
    expect_states("after enabling", state);
    end_test();
  endtask

  task automatic t_timeout();
    int arrival[NumLinks];
    int state  [NumLinks];
    int start;
    begin_test("lock_timeout", 11);
    c_timeout = 300;
    spread(arrival, 50, 60);
    g_mode[9] = GenDead;
    start_epoch(arrival);
    start = k_cur;
    wait_aligned(16'hFDFF, 300 + 3 * c_orbit, "alignment after timeout");
    if (k_cur - start < 300)
      fail($sformatf("aligned %0d crossings after reset, before the timeout", k_cur - start));
    all_states(state, StAligned);
    state[9] = StMasked;
    expect_states("link 9 never locked", state);
    if (!stat.timeout) fail("timeout status not set");
    if (p_timeout == 0) fail("timeout_o never pulsed");
    // link 9 locks with its BC0 among the others
    wait_lc(0, 0);
    g_lc[9] = g_lc[0];
    g_mode[9] = GenNormal;
    g_stim_clean[9] = k_cur + 1;
    xings(4);
    pulse_resync();
    wait_aligned(16'h0200, 3 * c_orbit, "link 9 after it locks");
    state[9] = StAligned;
    xings(c_orbit);
    expect_states("link 9 readmitted", state);
    end_test();
  endtask

  task automatic t_resync();
    int arrival[NumLinks];
    int state  [NumLinks];
    int start;
    begin_test("resync_restarts_search", 12);
    spread(arrival, 50, 50);
    arrival[5] = 150;
    start_epoch(arrival);
    wait_aligned(16'hFFDF, 4 * c_orbit, "alignment");
    all_states(state, StAligned);
    state[5] = StOutOfRange;
    expect_states("link 5 out of range", state);
    // a Resync restarts the out-of-range link alone, which is found out of range an orbit after
    // its first marker
    pulse_resync();
    xings(2 * c_orbit + 10);
    expect_states("after Resync", state);
    if (m_cnt_oor[5] != 1 || p_oor_xings != 1)
      fail($sformatf(
           "link 5 found out of range %0d times after the Resync, %0d pulses, expected once",
           m_cnt_oor[5],
           p_oor_xings
           ));
    // link 5 relocks in range; a Resync half an orbit later leaves its search as it is
    relock(5, mod(arrival[0] - arrival[5], c_orbit), 6);
    xings(6 + c_orbit / 2);
    start = k_cur;
    pulse_resync();
    wait_aligned(16'h0020, 3 * c_orbit, "link 5 after Resync");
    note($sformatf(
         "link 5 arrival %0d reference %0d delay %0d, input BC0 distance to link 0 is %0d",
         stat.arrival[5],
         stat.reference_arrival,
         stat.delay[5],
         mod(
             g_bc0_last[5] - g_bc0_last[0], c_orbit
         )
         ));
    note($sformatf("link 5 readmitted %0d crossings after the Resync", m_last_readmit[5] - start));
    if (m_last_readmit[5] >= 0 && m_last_readmit[5] - start > 2 * c_orbit + AutoDelayMax + 8)
      fail("readmission more than two orbits after the Resync");
    state[5] = StAligned;
    xings(c_orbit);
    expect_states("link 5 readmitted", state);
    end_test();
  endtask

  task automatic t_realign_rephase();
    int arrival[NumLinks];
    int state[NumLinks];
    int reference;
    int delays[NumLinks];
    begin_test("realign_command_and_rephase", 13);
    c_offset = 9;
    spread(arrival, 10, 60);
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    all_states(state, StAligned);
    expect_states("first alignment", state);
    reference = int'(stat.reference_arrival);
    for (int n = 0; n < NumLinks; n++) delays[n] = m_delay[n];
    pulse_realign();
    xings(10);
    wait_aligned('1, 4 * c_orbit, "realign command");
    xings(c_orbit);
    expect_states("after realign command", state);
    for (int n = 0; n < NumLinks; n++)
      if (m_delay[n] != delays[n]) fail($sformatf("link %0d delay moved", n));
    if (int'(stat.reference_arrival) != reference)
      fail($sformatf("reference moved to %0d", stat.reference_arrival));
    for (int n = 0; n < NumLinks; n++) g_rq_count[n] = 0;
    req_rephase = 1'b1;
    xings(10);
    for (int n = 0; n < NumLinks; n++)
      if (g_rq_count[n] == 0)
        fail($sformatf("no FIFO restart request to link %0d after a re-phase", n));
    wait_aligned('1, 4 * c_orbit, "re-phase");
    xings(c_orbit);
    expect_states("after re-phase", state);
    for (int n = 0; n < NumLinks; n++)
      if (m_delay[n] != delays[n]) fail($sformatf("link %0d delay moved", n));
    end_test();
  endtask

  // readmission at the ends of the automatic delay range, 0 and 65
  task automatic t_range_edges();
    int arrival[NumLinks];
    int state[NumLinks];
    int reference;
    begin_test("readmission_range_edges", 16);
    c_offset = 4;
    spread(arrival, 12, 59);
    arrival[2]  = 10;
    arrival[13] = 71;
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    reference = int'(stat.reference_arrival);
    all_states(state, StAligned);
    expect_states("first alignment", state);
    if (m_delay[2] != 63 + 4 || m_delay[13] != 2 + 4)
      fail($sformatf("model delays %0d and %0d", m_delay[2], m_delay[13]));
    // earliest link two crossings earlier: automatic delay 65
    wait_lc(2, 30);
    tx_slip(2, -2);
    wait_readmit(2, 0, 4 * c_orbit, "automatic delay 65");
    // one more: 66 is out of range
    wait_lc(2, 30);
    tx_slip(2, -1);
    xings(3 * c_orbit);
    state[2] = StOutOfRange;
    expect_states("automatic delay 66", state);
    // latest link two crossings later: automatic delay 0
    wait_lc(13, 30);
    tx_slip(13, 2);
    wait_readmit(13, 0, 4 * c_orbit, "automatic delay 0");
    // one more: -1 is out of range
    wait_lc(13, 30);
    tx_slip(13, 1);
    xings(3 * c_orbit);
    state[13] = StOutOfRange;
    expect_states("automatic delay -1", state);
    // both back into range, then a Resync
    tx_slip(2, 3);
    tx_slip(13, -3);
    xings(4);
    pulse_resync();
    wait_aligned(16'h2004, 3 * c_orbit, "back in range after a Resync");
    state[2]  = StAligned;
    state[13] = StAligned;
    xings(c_orbit);
    expect_states("back in range", state);
    if (int'(stat.reference_arrival) != reference)
      fail($sformatf("reference moved from %0d to %0d", reference, stat.reference_arrival));
    end_test();
  endtask

  // two spans of eight links each: the span of the lowest link index wins
  task automatic t_span_tie();
    int arrival[NumLinks];
    int state  [NumLinks];
    begin_test("span_tie_lowest_link", 15);
    c_orbit = 256;
    for (int n = 0; n < 8; n++) arrival[n] = 141 + rnd_below(40);
    for (int n = 8; n < NumLinks; n++) arrival[n] = 21 + rnd_below(40);
    arrival[0] = 140;
    arrival[8] = 20;
    start_epoch(arrival);
    wait_aligned(16'h00FF, 4 * c_orbit, "alignment of links 0 to 7");
    xings(c_orbit);
    for (int n = 0; n < NumLinks; n++) state[n] = (n < 8) ? StAligned : StOutOfRange;
    expect_states("links 8 to 15 out of range", state);
    end_test();
  endtask

  // random faults on random links, each link left alone for three orbits after its fault
  task automatic t_random(int seed);
    int arrival[NumLinks];
    int state[NumLinks];
    int orbits[5] = '{128, 160, 200, 256, 300};
    int last_event[NumLinks];
    int events;
    int link;
    int kind;
    int lc;
    int length;
    int shift;
    int auto_delay;
    int tries;
    stub_t flip;
    logic [4:0] flags;
    begin_test($sformatf("random_faults_seed_%0d", seed), 64'(seed));
    c_orbit = orbits[rnd_below(5)];
    c_offset = rnd_below(32);
    c_consecutive = 4 + rnd_below(9);
    c_in_span = c_consecutive + 4 + rnd_below(20);
    spread(arrival, rnd_below(c_orbit), rnd_below(64));
    note($sformatf(
         "orbit %0d offset %0d err_consecutive %0d err_in_span %0d",
         c_orbit,
         c_offset,
         c_consecutive,
         c_in_span
         ));
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    for (int n = 0; n < NumLinks; n++) last_event[n] = k_cur;
    events = 0;
    while (events < 24) begin
      xings(40 + rnd_below(100));
      link  = rnd_below(NumLinks);
      tries = 0;
      while ((m_mode[link] != ModeAligned || k_cur - last_event[link] < 3 * c_orbit) &&
             tries < NumLinks) begin
        link = (link + 1) % NumLinks;
        tries++;
      end
      if (tries == NumLinks) continue;
      events++;
      kind = rnd_below(6);
      lc   = rnd_below(c_orbit);
      case (kind)
        0: begin
          flags = '0;
          flip  = '0;
          case (rnd_below(
              5
          ))
            0: flags[FlagRxError] = 1'b1;
            1: flags[FlagOrder] = 1'b1;
            2: flags[FlagParity] = 1'b1;
            3: flip[StubBxLsbLo+rnd_below(2)] = 1'b1;
            default: flip[StubBc0Bit] = 1'b1;
          endcase
          note($sformatf("link %0d: one error at link crossing %0d", link, lc));
          inject(link, lc, flags, flip);
        end
        1: begin
          length = 1 + rnd_below(c_consecutive + 2);
          note($sformatf("link %0d: %0d receiver errors from link crossing %0d", link, length, lc));
          inject_run(link, lc, length, 5'b00001);
        end
        2: begin
          auto_delay = m_delay[link] - m_offset;
          shift = 0;
          while (shift == 0 || auto_delay - shift < 0 || auto_delay - shift > AlignSkewMax + m_guard)
          shift = rnd_below(13) - 6;
          note($sformatf("link %0d: transmitter slip %0d at link crossing %0d", link, shift, lc));
          wait_lc(link, lc);
          tx_slip(link, shift);
        end
        3: begin
          length = 60 + rnd_below(140);
          note($sformatf("link %0d: frozen for %0d crossings", link, length));
          wait_lc(link, lc);
          g_frozen[link] = make_stub(1 + rnd_below(c_orbit - 1));
          g_mode[link]   = GenFrozen;
          xings(length);
          g_mode[link] = GenNormal;
          g_stim_clean[link] = k_cur + 1;
        end
        4: begin
          length = 5 + rnd_below(60);
          note($sformatf("link %0d: loss of signal for %0d crossings", link, length));
          wait_lc(link, lc);
          g_mode[link] = GenDead;
          xings(length);
          g_mode[link] = GenNormal;
          g_stim_clean[link] = k_cur + 1;
        end
        default: begin
          lc = 1 + rnd_below(c_orbit - 1);
          note($sformatf("link %0d: BC0 missing and present at link crossing %0d", link, lc));
          inject(link, 0, 5'b00000, stub_t'(1) << StubBc0Bit);
          inject(link, lc, 5'b00000, stub_t'(1) << StubBc0Bit);
        end
      endcase
      last_event[link] = k_cur;
    end
    xings(3 * c_orbit);
    all_states(state, StAligned);
    expect_states("after random faults", state);
    for (int n = 0; n < NumLinks; n++)
      if (m_cnt_oos[n] != 0)
        note($sformatf(
             "link %0d: %0d out of sync, last readmission %0d crossings after readable data began",
             n,
             m_cnt_oos[n],
             m_readmit_time[n]
             ));
    end_test();
  endtask

  // single and double upsets in the delay-line RAM of one link
  task automatic t_delay_ecc();
    int arrival[NumLinks];
    int state[NumLinks];
    int depth;
    int single_count;
    begin_test("delay_line_ecc", 17);
    c_offset = 7;
    c_consecutive = 255;
    c_in_span = 255;
    spread(arrival, 41, 50);
    arrival[EccLink] = 40;
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    xings(c_orbit);
    ecc_allowed = 1'b1;
    depth = m_delay[EccLink];
    note($sformatf("link %0d total delay %0d", EccLink, depth));
    // a data bit: corrected, output unchanged
    flip_delay_line(5, -1);
    xings(depth + 20);
    single_count = p_ecc_single;
    note($sformatf("single error: %0d crossings with a correction", single_count));
    if (single_count < depth - 2 || single_count > depth + 2)
      fail($sformatf(
           "%0d crossings with a correction, %0d words were in the delay line", single_count, depth
           ));
    if (p_ecc_double != 0)
      fail($sformatf("%0d double-error crossings after a single upset", p_ecc_double));
    // two check bits: every word in flight delivered errored with its stub as received
    xings(DelayDepth);
    @(ev_xing);
    ecc_flip_k = k_cur;
    flip_delay_line(EccWordW - EccCheckW + 1, EccWordW - EccCheckW + 4);
    xings(depth + 20 + CheckLag);
    note($sformatf(
         "double error: %0d errored words, %0d double-error crossings", ecc_seen, p_ecc_double));
    if (ecc_seen < depth - 2 || ecc_seen > depth + 2)
      fail($sformatf(
           "%0d words errored by the double upset, %0d were in the delay line", ecc_seen, depth));
    if (p_ecc_double != ecc_seen)
      fail($sformatf("%0d double-error crossings for %0d errored words", p_ecc_double, ecc_seen));
    if (p_ecc_single != single_count)
      fail($sformatf("%0d corrections counted during the double upset", p_ecc_single - single_count
           ));
    xings(c_orbit);
    all_states(state, StAligned);
    expect_states("after delay-line upsets", state);
    end_test();
  endtask

  task automatic t_counter_clear();
    int arrival[NumLinks];
    int state[NumLinks];
    int settle;
    logic [NumLinks-1:0][AlignCountersPerLink-1:0] mask;
    begin_test("counter_clear", 18);
    spread(arrival, 30, 60);
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    settle = AutoDelayMax + CheckLag + 8;
    inject(2, 10, 5'b00000, stub_t'(1) << StubBxLsbLo);
    inject(2, 77, 5'b00000, stub_t'(1) << StubBc0Bit);
    inject(9, 20, 5'b00001, '0);
    inject(9, 30, 5'b00100, '0);
    inject(2, 120, 5'b01000, '0);
    wait_readmit(2, 0, 4 * c_orbit, "restart");
    xings(settle);
    check_counters("before any clear");
    note($sformatf(
         "link 2 counters %0d %0d %0d %0d, link 9 errored %0d",
         stat.counter[2][0],
         stat.counter[2][1],
         stat.counter[2][2],
         stat.counter[2][3],
         stat.counter[9][0]
         ));
    if (stat.counter[2][AlignCntErrored] == 0 || stat.counter[2][AlignCntOutOfSync] == 0 ||
        stat.counter[2][AlignCntReadmit] == 0 || stat.counter[2][AlignCntBc0Misplaced] == 0)
      fail("stimulus left a counter of link 2 at zero");
    // one counter of one link
    mask = '0;
    mask[2][AlignCntErrored] = 1'b1;
    clear_counters(mask);
    xings(settle);
    check_counters("errored-word counter of link 2 cleared");
    if (stat.counter[2][AlignCntErrored] != 0 || stat.counter[2][AlignCntOutOfSync] == 0)
      fail("clear of one counter did not act on that counter alone");
    // the other three of link 2 and one of link 9 in one pulse
    mask = '0;
    mask[2][AlignCntOutOfSync] = 1'b1;
    mask[2][AlignCntReadmit] = 1'b1;
    mask[2][AlignCntBc0Misplaced] = 1'b1;
    mask[9][AlignCntErrored] = 1'b1;
    clear_counters(mask);
    xings(settle);
    check_counters("three counters of link 2 and one of link 9 cleared");
    // a cleared counter counts again from zero
    inject(2, 50, 5'b00000, stub_t'(1) << StubBxLsbHi);
    xings(settle);
    check_counters("after a new error on link 2");
    if (stat.counter[2][AlignCntErrored] != 1)
      fail($sformatf(
           "link 2 errored-word counter %0d after one new error", stat.counter[2][AlignCntErrored]
           ));
    // every counter at once
    req_clear = 1'b1;
    @(ev_xing);
    xings(settle);
    check_counters("after clearing every counter");
    foreach (stat.counter[n, c])
      if (stat.counter[n][c] != 0)
        fail($sformatf("link %0d counter %0d reads %0d after clearing all", n, c, stat.counter[n][c]
             ));
    inject(9, 60, 5'b00001, '0);
    xings(c_orbit);
    all_states(state, StAligned);
    expect_states("after clears", state);
    end_test();
  endtask

  // a new global offset applied mid-run, up and then down
  task automatic t_offset_apply();
    int arrival[NumLinks];
    int state[NumLinks];
    int automatic_delay[NumLinks];
    int offsets[2] = '{20, 0};
    begin_test("global_offset_apply", 19);
    c_offset = 3;
    spread(arrival, 60, 60);
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    xings(c_orbit);
    all_states(state, StAligned);
    expect_states("before the apply", state);
    for (int n = 0; n < NumLinks; n++) automatic_delay[n] = m_delay[n] - m_offset;
    foreach (offsets[i]) begin
      wait_aligned_crossing(100 + 20 * i);
      apply_offset(offsets[i]);
      xings(c_orbit);
      expect_states($sformatf("after applying offset %0d", offsets[i]), state);
      if (disc_apply != i + 1)
        fail($sformatf("%0d discontinuity rows after %0d applies", disc_apply, i + 1));
      for (int n = 0; n < NumLinks; n++)
      if (int'(stat.delay[n]) != automatic_delay[n] + offsets[i])
        fail($sformatf(
             "link %0d total delay %0d, expected %0d",
             n,
             stat.delay[n],
             automatic_delay[n] + offsets[i]
             ));
    end
    end_test();
  endtask

  // orbit of 201: clean runs cross the orbit end from LSBs 00 to 00
  task automatic t_orbit_201();
    int arrival[NumLinks];
    int state[NumLinks];
    int reference;
    int links[3] = '{2, 7, 11};
    begin_test("orbit_201_slip_readmission", 20);
    c_orbit  = 201;
    c_offset = 6;
    spread(arrival, 20, 60);
    arrival[11] = 50;
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    xings(c_orbit);
    reference = int'(stat.reference_arrival);
    all_states(state, StAligned);
    expect_states("before the slips", state);
    // receiver slip: flagged word, restart, stream one crossing later
    wait_lc(2, 150);
    g_os_flags[2] = 5'b10000;
    @(ev_xing);
    relock(2, 1, RestartXings);
    // transmitter slip by one crossing later
    wait_lc(7, 120);
    tx_slip(7, 1);
    // FIFO restart, stream two crossings earlier
    wait_lc(11, 60);
    relock(11, -2, 6);
    foreach (links[i]) wait_readmit(links[i], 0, 3 * c_orbit, $sformatf("link %0d", links[i]));
    xings(c_orbit);
    expect_states("after readmission", state);
    foreach (links[i])
      if (m_cnt_oos[links[i]] != 1)
        fail($sformatf(
             "link %0d: model counts %0d out-of-sync declarations", links[i], m_cnt_oos[links[i]]));
    if (int'(stat.reference_arrival) != reference)
      fail($sformatf("reference moved from %0d to %0d", reference, stat.reference_arrival));
    end_test();
  endtask

  // corrupted markers and Resyncs, guard 0: the latest link arrives at 110 with delay 0, the
  // case link 16 crossings earlier with delay 16
  localparam int CaseLink = 4;
  localparam int LateLink = 15;
  localparam int CaseDelay = 16;

  task automatic start_case(string name, longint unsigned seed, input int orbit,
                            output int arrival[NumLinks]);
    start_aligned(name, seed, orbit, 50, 6, 1'b1, CaseDelay, arrival);
  endtask

  // every link aligned, the case link at the given total delay and the late link at 0, the other
  // links spread from base over width crossings, with link 0 at base when asked
  task automatic start_aligned(string name, longint unsigned seed, int orbit, int base, int width,
                               bit first_at_base, int delay, output int arrival[NumLinks]);
    int state[NumLinks];
    begin_test(name, seed);
    c_orbit = orbit;
    c_guard = 0;
    if (orbit > 2000) c_timeout = 8000;
    spread(arrival, base, width);
    if (first_at_base) arrival[0] = base;
    arrival[LateLink] = 110;
    arrival[CaseLink] = 110 - delay;
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    all_states(state, StAligned);
    expect_states("before the fault", state);
    if (int'(stat.delay[CaseLink]) != delay || int'(stat.delay[LateLink]) != 0)
      fail($sformatf(
           "delays %0d and %0d, expected %0d and 0",
           stat.delay[CaseLink],
           stat.delay[LateLink],
           delay
           ));
    begin_phase("the fault");
  endtask

  task automatic lose_lock(int n, int lc, int length);
    wait_lc(n, lc);
    g_mode[n] = GenDead;
    xings(length);
    g_mode[n] = GenNormal;
    g_stim_clean[n] = k_cur + 1;
  endtask

  task automatic expect_readmitted(int n, int delay, int from, string what);
    int state[NumLinks];
    if (m_cnt_readmit[n] == 0) return;
    note($sformatf(
         "link %0d readmitted in crossing %0d, %0d after crossing %0d (%s)",
         n,
         m_last_readmit[n] - 1,
         m_last_readmit[n] - 1 - from,
         from,
         what
         ));
    if (m_last_readmit[n] - 1 - from > 2 * c_orbit)
      fail($sformatf(
           "link %0d readmitted %0d crossings after %s, over two orbits",
           n,
           m_last_readmit[n] - 1 - from,
           what
           ));
    xings(c_orbit);
    all_states(state, StAligned);
    expect_states("after readmission", state);
    if (int'(stat.delay[n]) != delay)
      fail($sformatf("link %0d total delay %0d, expected %0d", n, stat.delay[n], delay));
  endtask

  task automatic expect_never_out_of_range(int n);
    if (m_cnt_oor[n] != 0 || d_oor_count[n] != 0 || p_oor_xings != 0)
      fail($sformatf(
           "link %0d found out of range %0d times, shown %0d times, %0d out_of_range_o pulses",
           n,
           m_cnt_oor[n],
           d_oor_count[n],
           p_oor_xings
           ));
  endtask

  // a corrupted marker a few crossings after the first real one of the search keeps the
  // crossing LSBs, so a delay taken from it delivers clean words of another crossing
  task automatic t_corrupt_near(int after);
    int arrival[NumLinks];
    int corrupt_k;
    start_case($sformatf("corrupted_marker_%0d_after_first", after), 30 + 64'(after), 200, arrival);
    watch_link  = CaseLink;
    watch_delay = CaseDelay;
    lose_lock(CaseLink, 120, 30);
    inject(CaseLink, after, 5'b00000, stub_t'(1) << StubBc0Bit);
    corrupt_k = k_cur;
    wait_readmit(CaseLink, 0, 3 * c_orbit, "corrupted marker");
    expect_readmitted(CaseLink, CaseDelay, corrupt_k, "the corrupted word");
    if (watch_wrong != 0) note($sformatf("%0d clean words of another crossing", watch_wrong));
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // a corrupted marker 100 crossings from the real ones, before or after the first real marker
  task automatic t_corrupt_far(bit after_real);
    int arrival[NumLinks];
    int corrupt_k;
    string place;
    place = after_real ? "after" : "before";
    start_case({"corrupted_marker_far_", place, "_real"}, 36 + 64'(after_real), 200, arrival);
    watch_link  = CaseLink;
    watch_delay = CaseDelay;
    lose_lock(CaseLink, after_real ? 120 : 20, 30);
    inject(CaseLink, 100, 5'b00000, stub_t'(1) << StubBc0Bit);
    corrupt_k = k_cur;
    wait_readmit(CaseLink, 0, 3 * c_orbit, "far corrupted marker");
    expect_readmitted(CaseLink, CaseDelay, corrupt_k + 1,
                      "the clean data after the corrupted word");
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // error propagation without the marker at aligned crossing 0 and a corrupted marker at 100:
  // out of sync by the marker rule, then readmitted at the same delay
  task automatic t_corrupt_missing();
    int arrival[NumLinks];
    int corrupt_k;
    start_case("marker_lost_and_corrupted_delay_0", 38, 200, arrival);
    watch_link  = LateLink;
    watch_delay = 0;
    inject(LateLink, 0, 5'b00001, stub_t'(1) << StubBc0Bit);
    inject(LateLink, 100, 5'b00000, stub_t'(1) << StubBc0Bit);
    corrupt_k = k_cur;
    wait_readmit(LateLink, 0, 3 * c_orbit, "marker lost and corrupted");
    if (m_cnt_oos[LateLink] != 1)
      fail($sformatf("model counts %0d out-of-sync declarations, expected 1", m_cnt_oos[LateLink]));
    expect_readmitted(LateLink, 0, corrupt_k, "the corrupted word");
    expect_never_out_of_range(LateLink);
    end_test();
  endtask

  // commanded realign-all with a corrupted marker on the latest link in its crossing fake_lc
  // before the real one: with the LSBs 11 of that crossing it gives no arrival, and with LSBs 00
  // it gives the arrival until the real marker takes it over an orbit later
  task automatic t_realign_corrupted(int fake_lc);
    int arrival[NumLinks];
    int state[NumLinks];
    int expected;
    if (fake_lc % 4 == 0) begin_test("realign_all_corrupted_marker_lsb_00_latest_link", 42);
    else begin_test("realign_all_corrupted_marker_latest_link", 39);
    c_guard = 0;
    spread(arrival, 50, 56);
    arrival[0] = 50;
    arrival[LateLink] = 110;
    start_epoch(arrival);
    wait_aligned('1, 4 * c_orbit, "alignment");
    begin_phase("the realign-all");
    wait_counter(20);
    pulse_realign();
    inject(LateLink, fake_lc, 5'b00000, stub_t'(1) << StubBc0Bit);
    xings(10);
    wait_aligned('1, 3 * c_orbit, "realign-all");
    xings(c_orbit);
    all_states(state, StAligned);
    expect_states("after the realign-all", state);
    if (int'(stat.reference_arrival) != 110)
      fail($sformatf("reference %0d, expected 110", stat.reference_arrival));
    for (int n = 0; n < NumLinks; n++) begin
      expected = mod(110 - arrival[n], c_orbit);
      if (int'(stat.delay[n]) != expected)
        fail($sformatf(
             "link %0d arriving at %0d: total delay %0d, expected %0d",
             n,
             arrival[n],
             stat.delay[n],
             expected
             ));
    end
    expect_never_out_of_range(LateLink);
    end_test();
  endtask

  // a corrupted marker with the LSBs 11 of its crossing, before the first real marker of the
  // search: no arrival, so the real marker gives it and confirms it an orbit later
  task automatic t_corrupt_lsb_11();
    int arrival[NumLinks];
    int corrupt_k;
    int marker_k;
    start_case("corrupted_marker_lsb_11_before_real", 43, 200, arrival);
    watch_link  = CaseLink;
    watch_delay = CaseDelay;
    lose_lock(CaseLink, 20, 30);
    inject(CaseLink, 99, 5'b00000, stub_t'(1) << StubBc0Bit);
    corrupt_k = k_cur;
    if (h_word[CaseLink][mod(corrupt_k, HistDepth)].stub[StubBxLsbHi:StubBxLsbLo] != 2'd3)
      fail($sformatf("corrupted marker in crossing %0d without LSBs 11", corrupt_k));
    wait_marker(CaseLink, corrupt_k + 1, marker_k);
    wait_readmit(CaseLink, 0, 3 * c_orbit, "corrupted marker with LSBs 11");
    expect_readmit_at(CaseLink, marker_k + c_orbit + 1, "an orbit after the real marker");
    expect_readmitted(CaseLink, CaseDelay, corrupt_k + 1,
                      "the clean data after the corrupted word");
    if (m_cnt_readmit[CaseLink] != 1)
      fail($sformatf("link %0d readmitted %0d times", CaseLink, m_cnt_readmit[CaseLink]));
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // orbit 3,563: the first marker of the search comes at the wrap, where the LSBs go from 10
  // to 00. With no arrival held no LSBs are expected, so the marker is readable and gives the
  // arrival. With a receiver error it gives none and the run goes on, so the next marker gives
  // the arrival an orbit later.
  task automatic t_wrap_marker(bit corrupted);
    int arrival[NumLinks];
    int marker_k;
    int corrupt_k;
    start_case(corrupted ? "wrap_marker_errored_orbit_3563" : "wrap_marker_orbit_3563",
               45 + 64'(corrupted), 3563, arrival);
    watch_link  = CaseLink;
    watch_delay = CaseDelay;
    lose_lock(CaseLink, c_orbit - 50, 40);
    if (corrupted) begin
      inject(CaseLink, 0, 5'b00001, '0);
      corrupt_k = k_cur;
      wait_marker(CaseLink, corrupt_k + 1, marker_k);
      if (marker_k != corrupt_k + c_orbit)
        fail($sformatf("next marker in crossing %0d, errored one in %0d", marker_k, corrupt_k));
      if (r_start[CaseLink][mod(marker_k, HistDepth)] > corrupt_k)
        fail($sformatf(
             "model run from crossing %0d, the errored marker in %0d ended the run before",
             r_start[CaseLink][mod(
                 marker_k, HistDepth
             )],
             corrupt_k
             ));
    end else begin
      wait_marker(CaseLink, k_cur + 1, marker_k);
      corrupt_k = -1;
    end
    wait_readmit(CaseLink, 0, 3 * c_orbit,
                 corrupted ? "errored marker at the wrap" : "marker at the wrap");
    expect_readmit_at(CaseLink, marker_k + c_orbit + 1, "an orbit after the marker");
    if (corrupted)
      expect_readmitted(CaseLink, CaseDelay, corrupt_k + 1,
                        "the clean data after the errored marker");
    else expect_readmitted(CaseLink, CaseDelay, marker_k, "the marker at the wrap");
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // orbit 3,563: the transmitter of an aligned link moves by four crossings. Later by four, the
  // word in the next marker crossing lacks the marker and carries LSBs 11, which still takes the
  // confirmation away, and the new marker comes four crossings after it. Earlier by four, the new
  // marker comes four crossings before the marker crossing, where the run expects LSBs 11, and is
  // readable by its own 00 and counted. The first marker crossing after the new marker switches
  // to it, and the word that confirms it an orbit after the new marker declares the link out of
  // sync. The delay follows the new arrival in that crossing, so the link is readmitted in the
  // next one, before the marker rule would judge the aligned orbit.
  task automatic t_slip_aligned(int shift);
    int arrival[NumLinks];
    int old_k;
    int slip_k;
    int new_k;
    int lack_k;
    int switch_k;
    int confirm_k;
    int s;
    start_case($sformatf("slip_%0d_on_an_aligned_link_orbit_3563", shift), shift > 0 ? 47 : 53,
               3563, arrival);
    watch_link  = CaseLink;
    watch_delay = CaseDelay;
    wait_marker(CaseLink, k_cur + 1, old_k);
    wait_lc(CaseLink, 1000);
    tx_slip(CaseLink, shift);
    slip_k = k_cur + 1;
    wait_marker(CaseLink, slip_k, new_k);
    if (new_k != old_k + c_orbit + shift)
      fail($sformatf("marker after the slip in crossing %0d, the one before in %0d", new_k, old_k));

    // the first marker crossing after the slip takes the confirmation away, and the first after
    // the new marker switches to it
    lack_k = old_k + c_orbit;
    switch_k = shift > 0 ? lack_k + c_orbit : lack_k;
    confirm_k = new_k + c_orbit;
    while (m_next <= confirm_k) @(ev_xing);
    s = mod(lack_k, HistDepth);
    if (!s_confirmed[CaseLink][s] || r_confirmed[CaseLink][s] || mod(
            r_arrival[CaseLink][s] - (shift > 0 ? old_k : new_k), c_orbit
        ) != 0)
      fail($sformatf(
           "marker crossing %0d after the slip: %s, the new marker in %0d",
           lack_k,
           run_str(
               CaseLink, lack_k
           ),
           new_k
           ));
    s = mod(switch_k, HistDepth);
    if (r_confirmed[CaseLink][s] || mod(r_arrival[CaseLink][s] - new_k, c_orbit) != 0)
      fail($sformatf(
           "marker crossing %0d after the new marker: %s, the new marker in %0d",
           switch_k,
           run_str(
               CaseLink, switch_k
           ),
           new_k
           ));
    s = mod(confirm_k, HistDepth);
    if (s_confirmed[CaseLink][s] || !r_confirms[CaseLink][s] || mod(
            r_arrival[CaseLink][s] - new_k, c_orbit
        ) != 0)
      fail($sformatf(
           "crossing %0d an orbit after the new marker: %s, the new marker in %0d",
           confirm_k,
           run_str(
               CaseLink, confirm_k
           ),
           new_k
           ));

    // out of sync in the crossing of the confirmation
    if (m_cnt_oos[CaseLink] != 1)
      fail($sformatf("model counts %0d out-of-sync declarations, expected 1", m_cnt_oos[CaseLink]));
    else if (m_oos_k[CaseLink] != confirm_k)
      fail($sformatf(
           "model declares out of sync in crossing %0d, the new arrival is confirmed in %0d",
           m_oos_k[CaseLink],
           confirm_k
           ));

    watch_delay = CaseDelay - shift;
    wait_readmit(CaseLink, 0, 3 * c_orbit, "slip on an aligned link");
    expect_readmit_at(CaseLink, confirm_k + 1, "the crossing after the confirmation");
    if (m_cnt_readmit[CaseLink] != 1)
      fail($sformatf("link %0d readmitted %0d times", CaseLink, m_cnt_readmit[CaseLink]));
    expect_readmitted(CaseLink, CaseDelay - shift, slip_k, "the slip");
    if (m_cnt_oos[CaseLink] != 1)
      fail($sformatf("link %0d out of sync %0d times, expected once", CaseLink, m_cnt_oos[CaseLink]
           ));
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // orbit 3,564, guard 0, offset 0: the latest link arrives at 110, and the case link arrives
  // delay crossings before it, which is then its total delay
  task automatic start_far_case(string name, longint unsigned seed, int delay);
    int arrival[NumLinks];
    start_aligned(name, seed, OrbitDefault, 66, 44, 1'b0, delay, arrival);
  endtask

  task automatic wait_model(int k);
    while (m_next <= k) @(ev_xing);
  endtask

  // every link but n delivered as the model gives, without an errored word or a declaration
  function automatic void expect_others_untouched(int n);
    for (int j = 0; j < NumLinks; j++) begin
      if (j == n) continue;
      if (m_diverged[j] || m_cnt_err[j] != 0 || m_cnt_oos[j] != 0 || m_cnt_readmit[j] != 0 ||
          m_mode[j] != ModeAligned)
        fail($sformatf(
             "link %0d touched: diverged %0d, %0d errored, %0d out of sync, %0d readmitted, mode %s",
             j,
             m_diverged[j],
             m_cnt_err[j],
             m_cnt_oos[j],
             m_cnt_readmit[j],
             m_mode[j].name()
             ));
    end
  endfunction

  function automatic void expect_counts(int n, int errored, int misplaced, int missing,
                                        int declared, int readmitted);
    if (m_cnt_err[n] != errored || m_cnt_misplaced[n] != misplaced ||
        m_cnt_missing[n] != missing || m_cnt_oos[n] != declared ||
        m_cnt_readmit[n] != readmitted)
      fail($sformatf(
           "link %0d counts %0d errored, %0d misplaced, %0d missing, %0d out of sync, %0d readmitted, expected %0d %0d %0d %0d %0d",
           n,
           m_cnt_err[n],
           m_cnt_misplaced[n],
           m_cnt_missing[n],
           m_cnt_oos[n],
           m_cnt_readmit[n],
           errored,
           misplaced,
           missing,
           declared,
           readmitted
           ));
  endfunction

  // the search of link n in crossing k after its word: arrival at crossing arrival_k, confirmed
  // or not, and whether the word confirmed it
  function automatic void expect_search(int n, int k, int arrival_k, bit is_confirmed, bit confirms,
                                        string what);
    int s;
    s = mod(k, HistDepth);
    if (r_arrival[n][s] < 0 || mod(
            r_arrival[n][s] - arrival_k, c_orbit
        ) != 0 || r_confirmed[n][s] != is_confirmed || r_confirms[n][s] != confirms)
      fail($sformatf(
           "crossing %0d, %s: %s%s, expected arrival %0d%s",
           k,
           what,
           run_str(
               n, k
           ),
           r_confirms[n][s] ? ", confirming" : "",
           mod(
               arrival_k, c_orbit
           ),
           is_confirmed ? " confirmed" : ""
           ));
  endfunction

  // no word from crossing first to last confirms an arrival other than the link's, checked as
  // the model passes each crossing
  task automatic expect_no_new_confirmation(int n, int first, int last);
    int s;
    for (int k = first; k <= last; k++) begin
      wait_model(k);
      s = mod(k, HistDepth);
      if (r_confirms[n][s] && mod(r_arrival[n][s], c_orbit) != m_arrival[n])
        fail($sformatf(
             "crossing %0d confirms arrival %0d, the link's is %0d",
             k,
             mod(
                 r_arrival[n][s], c_orbit
             ),
             m_arrival[n]
             ));
    end
  endtask

  // the whole row aligned, with link n at its delay
  task automatic expect_still_aligned(int n, int delay, string what);
    int state[NumLinks];
    xings(c_orbit / 4);
    all_states(state, StAligned);
    expect_states(what, state);
    if (int'(stat.delay[n]) != delay)
      fail($sformatf("link %0d total delay %0d, expected %0d", n, stat.delay[n], delay));
  endtask

  // rows of link n around a declaration on a new arrival in crossing c: errored through the old
  // delay in c, masked in c + 1, and from c + 2 delivered through the new delay or still masked
  function automatic void expect_declaration_rows(int n, int c, int old_delay, int new_delay,
                                                  bit readmitted);
    aligned_word_t got;
    got = o_row[mod(c, HistDepth)][n];
    if (got.status != StatusErrored || got.stub != h_word[n][mod(c-old_delay, HistDepth)].stub)
      fail($sformatf(
           "row of crossing %0d: link %0d %s, expected the word entering %0d crossings before, errored",
           c,
           n,
           word_str(
               got
           ),
           old_delay
           ));
    got = o_row[mod(c+1, HistDepth)][n];
    if (!is_masked(got))
      fail($sformatf("row of crossing %0d: link %0d %s, expected masked", c + 1, n, word_str(got)));
    got = o_row[mod(c+2, HistDepth)][n];
    if (readmitted && (is_masked(
            got
        ) || got.status == StatusErrored || got.stub != h_word[n][mod(
            c+2-new_delay, HistDepth
        )].stub))
      fail($sformatf(
           "row of crossing %0d: link %0d %s, expected the clean word entering %0d crossings before",
           c + 2,
           n,
           word_str(
               got
           ),
           new_delay
           ));
    if (!readmitted && !is_masked(got))
      fail($sformatf("row of crossing %0d: link %0d %s, expected masked", c + 2, n, word_str(got)));
  endfunction

  // orbit 3,564: the transmitter of an aligned link with total delay d skips four crossings
  // right after the stub of its crossing 0, or steps back four right after that of its crossing
  // 3. The new marker comes four crossings before the next marker crossing, or four after the
  // marker, and the next marker crossing switches the search to it. The word that confirms it an
  // orbit after the new marker declares the link out of sync, and in the next crossing the link
  // is readmitted with delay d + 4 or d - 4, or found out of range when d + 4 is beyond 63.
  task automatic t_slip_far(bit skip, int delay, longint unsigned seed);
    int state[NumLinks];
    int old_k;
    int slip_k;
    int new_k;
    int switch_k;
    int confirm_k;
    int new_delay;
    int first_row;
    bit in_range;
    new_delay = skip ? delay + 4 : delay - 4;
    in_range  = new_delay <= AlignSkewMax;
    start_far_case($sformatf("%s_on_an_aligned_link_delay_%0d", skip ? "skip_4" : "back_4", delay),
                   seed, delay);
    watch_link  = CaseLink;
    watch_delay = delay;
    wait_lc(CaseLink, skip ? 1 : 4);
    tx_slip(CaseLink, skip ? -4 : 4);
    slip_k = k_cur + 1;
    old_k  = slip_k - (skip ? 1 : 4);
    if (!h_word[CaseLink][mod(old_k, HistDepth)].stub[StubBc0Bit])
      fail($sformatf("no marker in crossing %0d before the slip", old_k));
    wait_marker(CaseLink, slip_k, new_k);
    if (new_k != old_k + (skip ? c_orbit - 4 : 4))
      fail($sformatf("marker after the slip in crossing %0d, the one before in %0d", new_k, old_k));
    switch_k  = old_k + c_orbit;
    confirm_k = new_k + c_orbit;
    wait_model(confirm_k);
    watch_delay = new_delay;
    wait_model(confirm_k + 2);
    expect_search(CaseLink, switch_k, new_k, 1'b0, 1'b0, "the marker crossing after the slip");
    expect_search(CaseLink, confirm_k, new_k, 1'b1, 1'b1, "an orbit after the new marker");
    if (m_cnt_oos[CaseLink] != 1 || m_oos_k[CaseLink] != confirm_k)
      fail($sformatf(
           "model counts %0d out-of-sync declarations, the last in crossing %0d, expected one in %0d",
           m_cnt_oos[CaseLink],
           m_oos_k[CaseLink],
           confirm_k
           ));
    expect_declaration_rows(CaseLink, confirm_k, delay, new_delay, in_range);
    if (in_range) begin
      wait_readmit(CaseLink, 0, 3 * c_orbit, "four-crossing slip");
      expect_readmit_at(CaseLink, confirm_k + 1, "the crossing after the confirmation");
      if (m_last_readmit[CaseLink] - 1 > slip_k + 2 * c_orbit)
        fail($sformatf(
             "readmitted in crossing %0d, after crossing %0d, two orbits after the slip",
             m_last_readmit[CaseLink] - 1,
             slip_k + 2 * c_orbit
             ));
      first_row = m_last_readmit[CaseLink];
      note($sformatf(
           "slip in crossing %0d, out of sync in %0d, delivered again from the row of %0d, %0d crossings later",
           slip_k,
           confirm_k,
           first_row,
           first_row - slip_k
           ));
      if (first_row - slip_k > 2 * OrbitDefault)
        fail($sformatf(
             "delivered again %0d crossings after the slip, not within %0d",
             first_row - slip_k,
             2 * OrbitDefault
             ));
      expect_readmitted(CaseLink, new_delay, slip_k, "the slip");
      expect_counts(CaseLink, skip ? 3 : 2, 1, skip ? 1 : 0, 1, 1);
    end else begin
      xings(c_orbit + 20);
      all_states(state, StAligned);
      state[CaseLink] = StOutOfRange;
      expect_states("an orbit after the new arrival is found out of range", state);
      if (m_cnt_oor[CaseLink] != 1 || d_oor_count[CaseLink] != 1 || p_oor_xings != 1 ||
          d_oor_rise[CaseLink] != confirm_k + 1 || d_pulse_k != confirm_k + 1)
        fail($sformatf(
             "found out of range %0d times, shown %0d times from %0d, %0d pulses, the last in %0d, expected once in %0d",
             m_cnt_oor[CaseLink],
             d_oor_count[CaseLink],
             d_oor_rise[CaseLink],
             p_oor_xings,
             d_pulse_k,
             confirm_k + 1
             ));
      expect_counts(CaseLink, 3, 1, 1, 1, 0);
    end
    expect_others_untouched(CaseLink);
    if (in_range) expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // a lone corrupted marker, LSBs 00, in transmitter crossing lc of an aligned link: counted by
  // the search, whose next marker crossing confirms the link's own arrival again
  task automatic t_lone_marker_aligned(int lc, int delay, longint unsigned seed);
    int corrupt_k;
    int next_k;
    int last_k;
    start_far_case($sformatf("lone_marker_at_%0d_on_an_aligned_link", lc), seed, delay);
    watch_link  = CaseLink;
    watch_delay = delay;
    inject(CaseLink, lc, 5'b00000, stub_t'(1) << StubBc0Bit);
    corrupt_k = k_cur;
    if (h_word[CaseLink][mod(corrupt_k, HistDepth)].stub[StubBxLsbHi:StubBxLsbLo] != 2'd0)
      fail($sformatf("corrupted marker in crossing %0d without LSBs 00", corrupt_k));
    wait_marker(CaseLink, corrupt_k + 1, next_k);
    last_k = next_k + delay + 2;
    wait_model(last_k);
    for (int k = corrupt_k; k < next_k; k++)
      expect_search(CaseLink, k, next_k, 1'b1, 1'b0, "after the corrupted marker");
    expect_search(CaseLink, next_k, next_k, 1'b1, 1'b1, "the next marker crossing");
    expect_no_new_confirmation(CaseLink, corrupt_k, last_k);
    expect_counts(CaseLink, 1, 1, 0, 0, 0);
    expect_still_aligned(CaseLink, delay, "after the corrupted marker");
    expect_counts(CaseLink, 1, 1, 0, 0, 0);
    expect_others_untouched(CaseLink);
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // a lost marker and one fake marker, LSBs 00, x crossings from it. A fake after the lost
  // marker falls in the same aligned orbit, whose end declares the link out of sync by the
  // marker rule, while the search keeps the link's arrival and confirms it at the next marker.
  // A fake before the lost marker falls in the orbit before, so the marker rule never applies,
  // the search switches to the fake unconfirmed and back to the real marker two orbits later,
  // and the link stays aligned.
  task automatic t_lost_fake_aligned(bit fake_first, int x, int delay, longint unsigned seed);
    int lost_k;
    int fake_k;
    int last_k;
    int oos_k;
    string name;
    stub_t bc0_bit;
    bc0_bit = stub_t'(1) << StubBc0Bit;
    if (fake_first) name = $sformatf("fake_marker_%0d_before_a_lost_one_on_an_aligned_link", x);
    else name = $sformatf("lost_marker_and_fake_%0d_after_on_an_aligned_link", x);
    start_far_case(name, seed, delay);
    watch_link  = CaseLink;
    watch_delay = delay;
    if (fake_first) begin
      inject(CaseLink, c_orbit - x, 5'b00000, bc0_bit);
      fake_k = k_cur;
      inject(CaseLink, 0, 5'b00000, bc0_bit);
      lost_k = k_cur;
    end else begin
      inject(CaseLink, 0, 5'b00000, bc0_bit);
      lost_k = k_cur;
      inject(CaseLink, x, 5'b00000, bc0_bit);
      fake_k = k_cur;
    end
    if (fake_k != lost_k + (fake_first ? -x : x))
      fail($sformatf("fake marker in crossing %0d, lost one in %0d", fake_k, lost_k));
    if (fake_first) begin
      last_k = lost_k + 2 * c_orbit + delay + 2;
      wait_model(last_k);
      expect_search(CaseLink, lost_k, fake_k, 1'b0, 1'b0, "the lost marker");
      expect_search(CaseLink, fake_k + c_orbit, fake_k, 1'b0, 1'b0, "an orbit after the fake");
      expect_search(CaseLink, fake_k + 2 * c_orbit, lost_k, 1'b0, 1'b0,
                    "two orbits after the fake");
      expect_search(CaseLink, lost_k + 2 * c_orbit, lost_k, 1'b1, 1'b1,
                    "two orbits after the lost marker");
      expect_no_new_confirmation(CaseLink, fake_k, last_k);
      expect_counts(CaseLink, 2, 1, 1, 0, 0);
      expect_still_aligned(CaseLink, delay, "after the fake and the lost marker");
      expect_counts(CaseLink, 2, 1, 1, 0, 0);
    end else begin
      oos_k  = lost_k + delay + c_orbit - 1;
      last_k = oos_k + 2;
      wait_model(last_k);
      expect_search(CaseLink, lost_k, lost_k, 1'b0, 1'b0, "the lost marker");
      expect_search(CaseLink, fake_k, lost_k, 1'b0, 1'b0, "the fake marker");
      expect_search(CaseLink, lost_k + c_orbit, lost_k, 1'b1, 1'b1,
                    "an orbit after the lost marker");
      expect_no_new_confirmation(CaseLink, lost_k, last_k);
      if (m_cnt_oos[CaseLink] != 1 || m_oos_k[CaseLink] != oos_k)
        fail($sformatf(
             "model counts %0d out-of-sync declarations, the last in crossing %0d, expected one in %0d at the orbit end",
             m_cnt_oos[CaseLink],
             m_oos_k[CaseLink],
             oos_k
             ));
      expect_declaration_rows(CaseLink, oos_k, delay, delay, 1'b1);
      wait_readmit(CaseLink, 0, 3 * c_orbit, "lost and fake marker");
      expect_readmit_at(CaseLink, oos_k + 1, "the crossing after the orbit end");
      expect_readmitted(CaseLink, delay, fake_k, "the fake marker");
      expect_counts(CaseLink, 3, 1, 1, 1, 1);
    end
    expect_others_untouched(CaseLink);
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // orbit 3,564: a four-crossing slip of an aligned link and one back before the new arrival is
  // confirmed. The first slip skips four after the stub of crossing 0 or steps back four after
  // that of crossing 3, and the second undoes it after the stub of transmitter crossing back_lc,
  // before the marker crossing that switches the search or after it. The new arrival is never
  // confirmed, so the link is never declared out of sync on it, and the search comes back to the
  // link's arrival. Only the marker rows are errored, and no aligned orbit has the marker missing
  // at crossing 0 and present elsewhere.
  task automatic t_slip_and_back(bit skip, int back_lc, bit after_switch, int delay,
                                 longint unsigned seed);
    int old_k;
    int slip_k;
    int new_k;
    int switch_k;
    int back_k;
    int return_k;
    int last_k;
    int errored;
    string name;
    name = skip ? "skip_4_then_back_4" : "back_4_then_skip_4";
    if (after_switch)
      name = $sformatf("%s_at_%0d_after_the_switch_on_an_aligned_link", name, back_lc);
    else name = $sformatf("%s_at_%0d_before_the_switch_on_an_aligned_link", name, back_lc);
    start_far_case(name, seed, delay);
    watch_link  = CaseLink;
    watch_delay = delay;
    wait_lc(CaseLink, skip ? 1 : 4);
    tx_slip(CaseLink, skip ? -4 : 4);
    slip_k = k_cur + 1;
    old_k  = slip_k - (skip ? 1 : 4);
    wait_marker(CaseLink, slip_k, new_k);
    switch_k = old_k + c_orbit;
    while (after_switch && k_cur < switch_k) @(ev_xing);
    wait_lc(CaseLink, mod(back_lc + 1, c_orbit));
    tx_slip(CaseLink, skip ? 4 : -4);
    back_k = k_cur + 1;
    if (back_k > new_k + c_orbit)
      fail($sformatf(
           "slip back in crossing %0d, after the confirmation in %0d", back_k, new_k + c_orbit));
    // the search comes back to the link's marker in its next marker crossing, or, once it has
    // switched, in the first one an orbit after the real marker comes back
    expect_no_new_confirmation(
        CaseLink, slip_k, after_switch ? old_k + 3 * c_orbit + delay + 2 : switch_k + delay + 2);
    if (!after_switch) begin
      return_k = switch_k;
      last_k   = switch_k + delay + 2;
      wait_model(last_k);
      expect_search(CaseLink, new_k, old_k, 1'b1, 1'b0, "the new marker");
      expect_search(CaseLink, switch_k, old_k, 1'b1, 1'b1, "the marker crossing after the slip");
      errored = 1;
    end else begin
      return_k = old_k + 3 * c_orbit;
      last_k   = return_k + delay + 2;
      wait_model(last_k);
      expect_search(CaseLink, switch_k, new_k, 1'b0, 1'b0, "the marker crossing after the slip");
      expect_search(CaseLink, new_k + c_orbit, new_k, 1'b0, 1'b0,
                    "the marker crossing of the new arrival");
      expect_search(CaseLink, new_k + 2 * c_orbit, old_k, 1'b0, 1'b0,
                    "an orbit after the real marker came back");
      expect_search(CaseLink, return_k, old_k, 1'b1, 1'b1, "the link's marker crossing");
      errored = 2;
    end
    expect_counts(CaseLink, errored, 1, errored - 1, 0, 0);
    expect_still_aligned(CaseLink, delay, "after the slip and the slip back");
    expect_counts(CaseLink, errored, 1, errored - 1, 0, 0);
    expect_others_untouched(CaseLink);
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // Resyncs every quarter orbit while a link searches after a loss of lock
  task automatic t_resync_searching();
    int arrival [NumLinks];
    int clean_k;
    start_case("resyncs_on_searching_link", 40, 200, arrival);
    wait_lc(CaseLink, 120);
    g_mode[CaseLink] = GenDead;
    xings(30);
    pulse_resync();
    xings(9);
    g_mode[CaseLink] = GenNormal;
    clean_k = k_cur + 1;
    g_stim_clean[CaseLink] = clean_k;
    for (int i = 0; i < 12; i++) begin
      xings(c_orbit / 4 - 1);
      pulse_resync();
    end
    if (m_cnt_readmit[CaseLink] == 0)
      fail($sformatf("link %0d not readmitted in three orbits of Resyncs", CaseLink));
    expect_readmitted(CaseLink, CaseDelay, clean_k, "the start of clean data");
    end_test();
  endtask

  // the latest link relocked one crossing later, found out of range one orbit after its marker
  task automatic late_link_out_of_range(output int state[NumLinks]);
    int marker_k;
    all_states(state, StAligned);
    wait_lc(LateLink, 100);
    relock(LateLink, 1, 6);
    wait_marker(LateLink, k_cur + 1, marker_k);
    xings(marker_k + c_orbit + 20 - k_cur);
    state[LateLink] = StOutOfRange;
    expect_states("latest link one crossing later", state);
  endtask

  // a Resync restarts the search of a link out of range, which is found again an orbit later
  task automatic t_resync_out_of_range();
    int arrival[NumLinks];
    int state[NumLinks];
    int resync_k;
    int marker_k;
    start_case("resync_on_out_of_range_link", 41, 200, arrival);
    late_link_out_of_range(state);
    if (m_cnt_oor[LateLink] != 1 || d_oor_count[LateLink] != 1 || p_oor_xings != 1)
      fail($sformatf(
           "found out of range %0d times, shown %0d times, %0d pulses, expected once each",
           m_cnt_oor[LateLink],
           d_oor_count[LateLink],
           p_oor_xings
           ));
    wait_lc(LateLink, 100);
    pulse_resync();
    resync_k = k_cur;
    xings(10);
    state[LateLink] = StMasked;
    expect_states("after the Resync", state);
    wait_marker(LateLink, resync_k + 2, marker_k);
    xings(marker_k + c_orbit + 12 - k_cur);
    state[LateLink] = StOutOfRange;
    expect_states("an orbit after the first marker after the Resync", state);
    if (d_pulse_k != marker_k + c_orbit + 1 || d_oor_rise[LateLink] != marker_k + c_orbit + 1)
      fail($sformatf(
           "out of range again in crossing %0d, shown from %0d, Resync in %0d, marker in %0d, expected in %0d",
           d_pulse_k,
           d_oor_rise[LateLink],
           resync_k,
           marker_k,
           marker_k + c_orbit + 1
           ));
    if (m_cnt_oor[LateLink] != 2 || d_oor_count[LateLink] != 2 || p_oor_xings != 2)
      fail($sformatf(
           "found out of range %0d times, shown %0d times, %0d pulses, expected twice each",
           m_cnt_oor[LateLink],
           d_oor_count[LateLink],
           p_oor_xings
           ));
    end_test();
  endtask

  // a loss of lock, then clean data with the same timing whose first marker is cleared and a
  // fake marker set in transmitter crossing fake_lc of the same orbit: the fake gives the
  // arrival, the next real marker takes it back and confirms it an orbit later
  task automatic t_lost_then_fake(int fake_lc);
    int arrival[NumLinks];
    int lost_k;
    int fake_k;
    stub_t bc0_bit;
    start_case($sformatf("lost_marker_then_fake_at_%0d", fake_lc), 50 + 64'(fake_lc), OrbitDefault,
               arrival);
    bc0_bit = stub_t'(1) << StubBc0Bit;
    watch_link = CaseLink;
    watch_delay = CaseDelay;
    lose_lock(CaseLink, c_orbit - 50, 40);
    inject(CaseLink, 0, 5'b00000, bc0_bit);
    lost_k = k_cur;
    inject(CaseLink, fake_lc, 5'b00000, bc0_bit);
    fake_k = k_cur;
    wait_readmit(CaseLink, 0, 3 * c_orbit, "marker lost, then a fake one");
    expect_readmit_at(CaseLink, lost_k + 2 * c_orbit + 1, "an orbit after the next real marker");
    expect_readmitted(CaseLink, CaseDelay, fake_k, "the fake marker");
    if (m_cnt_readmit[CaseLink] != 1)
      fail($sformatf("link %0d readmitted %0d times", CaseLink, m_cnt_readmit[CaseLink]));
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // word errors at 1e-3 on four links from reset: the first realign-all confirms every link an
  // orbit after its first marker and admits it
  task automatic t_realign_isolated_errors();
    int arrival[NumLinks];
    int state[NumLinks];
    int errored[4] = '{1, 6, 9, 14};
    begin_test("realign_all_isolated_errors", 51);
    c_orbit = OrbitDefault;
    c_guard = 0;
    c_timeout = 8000;
    g_search_kinds = 1'b1;
    spread(arrival, 50, 56);
    foreach (errored[i]) g_rate[errored[i]] = 1000;
    start_epoch(arrival);
    wait_aligned('1, 3 * c_orbit, "first realign-all");
    note($sformatf(
         "wait ended in crossing %0d, measurement in %0d, %0d later",
         ra_wait_end,
         ra_end,
         ra_end - ra_wait_end
         ));
    if (ra_end - ra_wait_end > 2 * c_orbit)
      fail(
          $sformatf(
          "measurement ended %0d crossings after the wait, past E + 2 * orbit", ra_end - ra_wait_end
          ));
    if (al_span != '1) fail($sformatf("span %04x, every link expected", al_span));
    for (int n = 0; n < NumLinks; n++)
      if (m_cnt_admit[n] != 1) fail($sformatf("link %0d admitted %0d times", n, m_cnt_admit[n]));
    xings(2 * c_orbit);
    foreach (errored[i]) g_rate[errored[i]] = 0;
    xings(AutoDelayMax + 2 * CheckLag);
    note($sformatf(
         "errored words on links 1 6 9 14: %0d %0d %0d %0d",
         m_cnt_err[1],
         m_cnt_err[6],
         m_cnt_err[9],
         m_cnt_err[14]
         ));
    if (m_cnt_err[1] + m_cnt_err[6] + m_cnt_err[9] + m_cnt_err[14] < 8)
      fail("too few errored words injected");
    for (int n = 0; n < NumLinks; n++)
      if (m_cnt_oos[n] != 0) fail($sformatf("link %0d out of sync on isolated errors", n));
    all_states(state, StAligned);
    expect_states("after isolated errors", state);
    end_test();
  endtask

  // word errors at 1e-3 on a link that loses lock: readmitted within two orbits of clean data
  task automatic t_masked_isolated_errors();
    int arrival [NumLinks];
    int clean_k;
    start_case("isolated_errors_on_a_masked_link", 52, OrbitDefault, arrival);
    g_search_kinds   = 1'b1;
    g_rate[CaseLink] = 1000;
    xings(c_orbit / 2);
    lose_lock(CaseLink, 1000, 40);
    clean_k = k_cur + 1;
    wait_readmit(CaseLink, 0, 3 * c_orbit, "isolated errors");
    note($sformatf(
         "link %0d readmitted in crossing %0d, %0d after clean data",
         CaseLink,
         m_last_readmit[CaseLink] - 1,
         m_last_readmit[CaseLink] - 1 - clean_k
         ));
    if (m_cnt_readmit[CaseLink] != 0 && m_last_readmit[CaseLink] - 1 - clean_k > 2 * c_orbit)
      fail($sformatf(
           "link %0d readmitted %0d crossings after clean data, over two orbits",
           CaseLink,
           m_last_readmit[CaseLink] - 1 - clean_k
           ));
    expect_readmitted(CaseLink, CaseDelay, clean_k, "clean data");
    g_rate[CaseLink] = 0;
    xings(AutoDelayMax + 2 * CheckLag);
    note($sformatf("link %0d: %0d errored words", CaseLink, m_cnt_err[CaseLink]));
    if (m_cnt_oos[CaseLink] != 1)
      fail($sformatf("link %0d out of sync %0d times, expected once", CaseLink, m_cnt_oos[CaseLink]
           ));
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // a transmitter slip by a multiple of four on a link whose arrival is not yet confirmed: the
  // new marker becomes the arrival and is confirmed an orbit after it
  task automatic t_slip_searching(int shift);
    int arrival [NumLinks];
    int first_k;
    int slip_k;
    int new_k;
    start_case($sformatf("slip_%0d_on_a_searching_link", shift), 60 + 64'(shift + 8), 200, arrival);
    lose_lock(CaseLink, 120, 30);
    watch_link  = CaseLink;
    watch_delay = CaseDelay - shift;
    wait_marker(CaseLink, k_cur + 1, first_k);
    wait_lc(CaseLink, 100);
    tx_slip(CaseLink, shift);
    slip_k = k_cur + 1;
    wait_marker(CaseLink, slip_k, new_k);
    if (new_k != first_k + c_orbit + shift)
      fail($sformatf("marker after the slip in crossing %0d, first marker in %0d", new_k, first_k));
    wait_readmit(CaseLink, 0, 3 * c_orbit, "slip on a searching link");
    expect_readmit_at(CaseLink, new_k + c_orbit + 1, "an orbit after the new marker");
    expect_readmitted(CaseLink, CaseDelay - shift, slip_k, "the slip");
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // errored words on a link whose arrival is not yet confirmed: err_consecutive of them, or
  // err_in_span in one block, end the run and the next marker gives the arrival afresh
  task automatic t_search_run_end(bit spread_out, int count);
    int arrival[NumLinks];
    int first_k;
    int last_k;
    int limit;
    bit ends;
    string name;
    name = spread_out ? "in_one_block" : "consecutive";
    start_case($sformatf("search_run_%0d_errored_words_%s", count, name), 70 + 64'(count), 200,
               arrival);
    watch_link  = CaseLink;
    watch_delay = CaseDelay;
    lose_lock(CaseLink, 120, 30);
    wait_marker(CaseLink, k_cur + 1, first_k);
    // link crossings 34 to 97 make one block of the arrival counter
    if (spread_out) begin
      for (int i = 0; i < count; i++) inject(CaseLink, 37 + 4 * i, 5'b00001, '0);
      limit = c_in_span;
    end else begin
      inject_run(CaseLink, 40, count, 5'b00001);
      limit = c_consecutive;
    end
    last_k = k_cur;
    ends   = count >= limit;
    wait_readmit(CaseLink, 0, 3 * c_orbit, "errored words in the search");
    expect_readmit_at(CaseLink, first_k + (ends ? 2 : 1) * c_orbit + 1,
                      ends ? "an orbit after the first marker of the new run" :
                      "an orbit after the first marker");
    expect_readmitted(CaseLink, CaseDelay, last_k, "the last errored word");
    expect_never_out_of_range(CaseLink);
    end_test();
  endtask

  // a fake marker on an out-of-range link with a confirmed arrival, where it would give a delay
  // in range: the link stays out of range and is never readmitted
  task automatic t_fake_on_confirmed();
    int arrival[NumLinks];
    int state  [NumLinks];
    start_case("fake_marker_on_an_out_of_range_link", 49, 200, arrival);
    late_link_out_of_range(state);
    begin_phase("the fake marker");
    inject(LateLink, c_orbit - 10, 5'b00000, stub_t'(1) << StubBc0Bit);
    xings(2 * c_orbit);
    expect_states("two orbits after the fake marker", state);
    if (m_cnt_oor[LateLink] != 1 || d_oor_count[LateLink] != 1 || p_oor_xings != 1)
      fail($sformatf(
           "found out of range %0d times, shown %0d times, %0d pulses, expected once each",
           m_cnt_oor[LateLink],
           d_oor_count[LateLink],
           p_oor_xings
           ));
    if (m_cnt_readmit[LateLink] != 0)
      fail($sformatf("link %0d readmitted %0d times", LateLink, m_cnt_readmit[LateLink]));
    end_test();
  endtask

  // an out-of-range link whose marker is cleared once: the marker crossing without it takes the
  // confirmation away, so the link shows masked from that crossing, and the next marker confirms
  // the arrival again and finds the link out of range once more
  task automatic t_lost_on_out_of_range();
    int arrival[NumLinks];
    int state  [NumLinks];
    int lost_k;
    start_case("lost_marker_on_an_out_of_range_link", 48, 200, arrival);
    late_link_out_of_range(state);
    begin_phase("the lost marker");
    inject(LateLink, 0, 5'b00000, stub_t'(1) << StubBc0Bit);
    lost_k = k_cur;
    xings(10);
    state[LateLink] = StMasked;
    expect_states("after the lost marker", state);
    note($sformatf(
         "marker lost in crossing %0d, confirmation taken away in %0d, masked shown from %0d",
         lost_k,
         m_oor_lost[LateLink],
         d_oor_fall[LateLink]
         ));
    if (m_oor_lost[LateLink] != lost_k || d_oor_fall[LateLink] != lost_k)
      fail($sformatf(
           "marker lost in crossing %0d, confirmation taken away in %0d, masked shown from %0d",
           lost_k,
           m_oor_lost[LateLink],
           d_oor_fall[LateLink]
           ));
    xings(lost_k + c_orbit + 10 - k_cur);
    state[LateLink] = StOutOfRange;
    expect_states("an orbit after the lost marker", state);
    if (d_pulse_k != lost_k + c_orbit + 1 || d_oor_rise[LateLink] != lost_k + c_orbit + 1)
      fail($sformatf(
           "out of range again in crossing %0d, shown from %0d, marker lost in %0d, expected in %0d",
           d_pulse_k,
           d_oor_rise[LateLink],
           lost_k,
           lost_k + c_orbit + 1
           ));
    if (m_cnt_oor[LateLink] != 2 || d_oor_count[LateLink] != 2 || p_oor_xings != 2)
      fail($sformatf(
           "found out of range %0d times, shown %0d times, %0d pulses, expected twice each",
           m_cnt_oor[LateLink],
           d_oor_count[LateLink],
           p_oor_xings
           ));
    if (m_cnt_readmit[LateLink] != 0)
      fail($sformatf("link %0d readmitted %0d times", LateLink, m_cnt_readmit[LateLink]));
    end_test();
  endtask

  initial begin
    string only;
    static int random_seeds[5] = '{101, 202, 303, 404, 505};
    $display("aligner testbench from the interface specification");
    if (!$value$plusargs("only=%s", only)) only = "";
    void'($value$plusargs("trace_link=%d", trace_link));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    xings(8);
    t_align_basic();
    if (only == "" || only == "wrap") t_wrap_short();
    if (only == "" || only == "odd") t_orbit_odd();
    if (only == "" || only == "checks") t_word_checks();
    if (only == "" || only == "consecutive") t_consecutive();
    if (only == "" || only == "frozen") t_frozen();
    if (only == "" || only == "early") t_bc0_early();
    if (only == "" || only == "slips") t_slips();
    if (only == "" || only == "relock") t_relock_latest();
    if (only == "" || only == "disabled") t_disabled();
    if (only == "" || only == "timeout") t_timeout();
    if (only == "" || only == "resync") t_resync();
    if (only == "" || only == "realign") t_realign_rephase();
    if (only == "" || only == "edges") t_range_edges();
    if (only == "" || only == "tie") t_span_tie();
    if (only == "" || only == "long") t_long_orbit();
    if (only == "" || only == "ecc") t_delay_ecc();
    if (only == "" || only == "clear") t_counter_clear();
    if (only == "" || only == "offset") t_offset_apply();
    if (only == "" || only == "orbit201") t_orbit_201();
    if (only == "" || only == "corrupt_near") begin
      t_corrupt_near(4);
      t_corrupt_near(8);
    end
    if (only == "" || only == "corrupt_far") begin
      t_corrupt_far(1'b0);
      t_corrupt_far(1'b1);
    end
    if (only == "" || only == "corrupt_lost") t_corrupt_missing();
    if (only == "" || only == "realign_corrupt") begin
      t_realign_corrupted(199);
      t_realign_corrupted(196);
    end
    if (only == "" || only == "corrupt_lsb") t_corrupt_lsb_11();
    if (only == "" || only == "wrap_marker") begin
      t_wrap_marker(1'b0);
      t_wrap_marker(1'b1);
    end
    if (only == "" || only == "resync_search") t_resync_searching();
    if (only == "" || only == "resync_range") t_resync_out_of_range();
    if (only == "" || only == "lost_fake") begin
      t_lost_then_fake(OrbitDefault - 8);
      t_lost_then_fake(OrbitDefault - 4);
    end
    if (only == "" || only == "realign_errors") t_realign_isolated_errors();
    if (only == "" || only == "masked_errors") t_masked_isolated_errors();
    if (only == "" || only == "slip_search") begin
      t_slip_searching(4);
      t_slip_searching(-4);
    end
    if (only == "" || only == "run_end") begin
      t_search_run_end(1'b0, 7);
      t_search_run_end(1'b0, 8);
      t_search_run_end(1'b1, 15);
      t_search_run_end(1'b1, 16);
    end
    if (only == "" || only == "fake_confirmed") t_fake_on_confirmed();
    if (only == "" || only == "slip_aligned") begin
      t_slip_aligned(4);
      t_slip_aligned(-4);
    end
    if (only == "" || only == "lost_range") t_lost_on_out_of_range();
    if (only == "" || only == "slip_far") begin
      t_slip_far(1'b1, 46, 80);
      t_slip_far(1'b1, 55, 81);
      t_slip_far(1'b1, 59, 82);
      t_slip_far(1'b0, 47, 83);
      t_slip_far(1'b0, 53, 84);
    end
    if (only == "" || only == "slip_far_range") begin
      t_slip_far(1'b1, 60, 85);
      t_slip_far(1'b1, 63, 86);
    end
    if (only == "" || only == "marker_aligned") begin
      t_lone_marker_aligned(4, 50, 87);
      t_lone_marker_aligned(1776, 54, 88);
      t_lone_marker_aligned(OrbitDefault - 4, 48, 89);
      t_lost_fake_aligned(1'b0, 8, 49, 90);
      t_lost_fake_aligned(1'b0, 2000, 52, 91);
      t_lost_fake_aligned(1'b1, 8, 46, 92);
      t_lost_fake_aligned(1'b1, 500, 55, 93);
    end
    if (only == "" || only == "slip_back") begin
      t_slip_and_back(1'b1, 1, 1'b0, 50, 94);
      t_slip_and_back(1'b1, 1782, 1'b1, 51, 95);
      t_slip_and_back(1'b1, OrbitDefault - 1, 1'b1, 47, 96);
      t_slip_and_back(1'b0, 1, 1'b0, 52, 97);
      t_slip_and_back(1'b0, OrbitDefault - 1, 1'b1, 53, 98);
    end
    if (only == "" || only == "random") begin
      foreach (random_seeds[i]) t_random(random_seeds[i]);
    end
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "aligner specification tests failed");
    $finish;
  end

endmodule
