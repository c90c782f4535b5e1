module tb_sey_aligner;
  import sey_pkg::*;

  localparam int Orbit = 1200;
  localparam int Base = Orbit - 20;
  localparam int MisplacedDistance = 500;
  localparam int MisplacedLink = 15;
  localparam int LatestLink = 9;
  localparam int SecondLink = 8;
  localparam int EccLink = 0;
  localparam int RelockShift = 2;
  localparam int RestartCrossings = 6;
  localparam int NewOffset = 3;
  localparam int MarkerSlipLink = 3;
  localparam int MarkerSlip = 4;
  localparam int CrossingSlipLink = 5;
  localparam int CrossingSlip = 1;
  localparam int OddOrbit = Orbit + 2;
  localparam int OddRestartLink = 7;
  localparam int OddRestartCrossing = OddOrbit / 2;
  localparam int ShortOrbit = 1000;
  localparam int WatchdogCycles = 240 * Orbit;
  // the first part of the test runs with a guard of two crossings
  localparam int InitialGuard = 2;
  localparam int SkewLink = 12;
  localparam int InjectLink = 6;
  localparam int InjectRows = 5;
  localparam aligned_word_t InjectWord = '{status: StatusValid, stub: 32'hA5A5_0F0F};
  localparam int PrbsLink = 10;
  // markers corrupted this far after the real one on a searching link, and Resyncs a quarter
  // orbit apart
  localparam int SearchLink = 11;
  localparam int NearMarker = 4;
  localparam int FarMarker = 100;
  localparam int ResyncsPerOrbit = 4;
  // a lost first marker and a marker corrupted this far before the next real one
  localparam int FakeLead = 8;
  // the realign-all of the measurement limit starts this many crossings before a marker of the
  // latest link, and errored words end this many crossings before a marker
  localparam int LatestLead = 20;
  localparam int BurstGap = 16;
  // links with random word faults at about one word in NoiseWords after a core reset
  localparam int NoiseWords = 1000;
  localparam int NoisyLinks[5] = '{1, 4, 7, 10, 13};
  // arrivals relative to link 0 for the out-of-range case: link 14 lies one crossing past the span
  // of links 0 to 13, and its automatic delay of 1 is one the search would accept
  localparam int RangeLink = 14;
  localparam int RangeGuard = 2;
  localparam int RangeArrival[NumLinks] = '{
      0,
      0,
      5,
      10,
      15,
      20,
      25,
      30,
      35,
      40,
      45,
      50,
      55,
      63,
      64,
      MisplacedDistance
  };

  // arrival of each link relative to Base; links 8 and 9 are the two latest
  localparam int ArrivalOffset[NumLinks] = '{
      0,
      5,
      11,
      17,
      23,
      28,
      33,
      38,
      40,
      41,
      12,
      3,
      30,
      21,
      8,
      MisplacedDistance
  };

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_rx_if rx ();
  sey_aligned_if aligned ();
  sey_inject_if inject ();
  sey_coord_if coord ();
  sey_align_stat_if stat ();

  logic ecc_single;
  logic ecc_double;
  logic link_error;
  logic out_of_sync;
  logic out_of_range;
  logic timeout;
  logic seu;

  sey_aligner u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .timing        (timing),
      .cfg           (cfg),
      .rx            (rx),
      .aligned       (aligned),
      .coord         (coord),
      .inject        (inject),
      .stat          (stat),
      .ecc_single_o  (ecc_single),
      .ecc_double_o  (ecc_double),
      .link_error_o  (link_error),
      .out_of_sync_o (out_of_sync),
      .out_of_range_o(out_of_range),
      .timeout_o     (timeout),
      .seu_o         (seu)
  );

  int passed;
  int failed;

  function automatic void check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at %0t: %s", $time, message);
    end
  endfunction

  // configuration
  `include "tb_cfg_reset.svh"

  initial begin
    cfg_reset_values();
    cfg.orbit          = BxW'(Orbit);
    cfg.guard          = AlignGuardW'(InitialGuard);
    cfg.prbs_enable    = '0;
    stat.counter_clear = '0;
    inject.row         = '0;
    inject.replace     = '0;
  end

  // crossing timing: xing every second cycle, bx counted in the xing cycle
  int crossing;
  int orbit_length = Orbit;
  int bx_origin = 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing.xing  <= 1'b0;
      timing.phase <= 1'b1;
      timing.bx    <= '0;
      crossing     <= -1;
    end else begin
      timing.xing  <= ~timing.xing;
      timing.phase <= timing.xing;
      if (!timing.xing) begin
        timing.bx <= BxW'(modulo(crossing + 1 - bx_origin));
        crossing  <= crossing + 1;
      end
    end
  end

  initial begin
    timing.l1a          = 1'b0;
    timing.evt          = '0;
    timing.bc0          = 1'b0;
    timing.bcr          = 1'b0;
    timing.ecr          = 1'b0;
    timing.resync       = 1'b0;
    timing.test_pulse   = 1'b0;
    timing.rephase      = 1'b0;
    timing.apply_shadow = 1'b0;
  end

  // link model: the word of input crossing k is presented from the k-th xing
  // cycle to the next, as the receiver does; link n sends its crossing 0 when
  // k = Base + offset (mod Orbit)
  int link_phase[NumLinks];
  int restart_until[NumLinks];
  int word_fault[NumLinks][int];
  int input_index;

  // single-word faults
  localparam int FaultMarker = 0;
  localparam int FaultStatus = 1;
  localparam int FaultOrder = 2;
  localparam int FaultCrossing = 3;
  localparam int FaultKinds = 4;

  // Random faults stay off the marker words. A random marker falls on a word with crossing LSBs
  // 00, which the search cannot tell from a real one, and comes at most once an orbit.
  bit noisy[NumLinks];
  bit noise_markers;
  int noise_from;
  int last_fake[NumLinks];
  int noise_faults[NumLinks];

  function automatic rx_stub_t with_fault(input rx_stub_t word, input int kind);
    case (kind)
      FaultMarker: word.stub[StubBc0Bit] = ~word.stub[StubBc0Bit];
      FaultStatus: word.rx_error = 1'b1;
      FaultOrder: word.order_error = 1'b1;
      FaultCrossing: word.stub[StubBxLsbLo] = ~word.stub[StubBxLsbLo];
      default: ;
    endcase
    return word;
  endfunction

  function automatic int modulo(input int value);
    return ((value % orbit_length) + orbit_length) % orbit_length;
  endfunction

  function automatic stub_t link_stub(input int link, input int link_crossing);
    stub_t stub;
    stub = '0;
    stub[StubOrder1Bit] = 1'b1;
    stub[StubBc0Bit] = link_crossing == 0;
    stub[StubBxLsbHi:StubBxLsbLo] = 2'(link_crossing);
    stub[StubValidBit] = (link_crossing % 3) != 0;
    stub[StubQualityHi:StubQualityLo] = 4'(link ^ link_crossing);
    stub[19:16] = 4'(link);
    stub[11:0] = 12'(link_crossing);
    return stub;
  endfunction

  initial begin
    for (int link = 0; link < NumLinks; link++) begin
      link_phase[link]    = modulo(-(Base + ArrivalOffset[link]));
      restart_until[link] = 0;
      noisy[link]         = 1'b0;
      last_fake[link]     = 0;
      noise_faults[link]  = 0;
    end
    noise_markers = 1'b0;
    noise_from    = 0;
    rx.word   = '0;
    rx.locked = '1;
  end

  initial begin
    input_index = 0;
    forever begin
      @(posedge clk);
      if (!rst_n || timing.xing) continue;
      for (int link = 0; link < NumLinks; link++) begin
        rx_stub_t word;
        int       link_crossing;
        int       kind;
        word = '0;
        word.present = 1'b1;
        link_crossing = modulo(input_index + link_phase[link]);
        if (input_index < restart_until[link]) begin
          word.restart = 1'b1;
        end else begin
          word.stub = link_stub(link, link_crossing);
          if (word_fault[link].exists(input_index)) begin
            word = with_fault(word, word_fault[link][input_index]);
          end else if (noisy[link] && input_index >= noise_from && link_crossing != 0 &&
                       $urandom_range(
                  NoiseWords - 1
              ) == 0) begin
            kind = int'($urandom_range(FaultKinds - 1));
            if (kind != FaultMarker) begin
              word = with_fault(word, kind);
              noise_faults[link]++;
            end else if (noise_markers && link_crossing % 4 == 0 &&
                         input_index - last_fake[link] >= orbit_length) begin
              word = with_fault(word, kind);
              last_fake[link] = input_index;
              noise_faults[link]++;
            end
          end
        end
        rx.word[link] <= word;
      end
      input_index <= input_index + 1;
    end
  end

  // expected alignment from the span rule
  int tb_guard = InitialGuard;
  int expected_reference;
  int expected_auto[NumLinks];
  bit expected_span[NumLinks];

  function automatic void compute_expected(input int arrival[NumLinks], input bit locked[NumLinks]);
    int best_count;
    logic [LinkIdxW-1:0] best_link;
    int best_extent;
    best_count  = 0;
    best_link   = 0;
    best_extent = 0;
    for (int i = 0; i < NumLinks; i++) begin
      int count;
      int extent;
      if (!locked[i]) continue;
      count  = 0;
      extent = 0;
      for (int j = 0; j < NumLinks; j++) begin
        int distance;
        distance = modulo(arrival[j] - arrival[i]);
        if (locked[j] && distance < AlignSpan) begin
          count++;
          if (distance > extent) extent = distance;
        end
      end
      if (count > best_count) begin
        best_count  = count;
        best_link   = LinkIdxW'(i);
        best_extent = extent;
      end
    end
    expected_reference = modulo(arrival[best_link] + best_extent + tb_guard);
    for (int j = 0; j < NumLinks; j++) begin
      expected_span[j] = modulo(arrival[j] - arrival[best_link]) < AlignSpan;
      expected_auto[j] = modulo(expected_reference - arrival[j]);
    end
  endfunction

  // row monitor
  bit                 monitor_on;
  int                 previous_common;
  int                 errored_rows        [NumLinks];
  int                 masked_rows         [NumLinks];
  bit                 exempt              [NumLinks];
  int                 unmasked_misplaced;
  int                 inconsistent_rows;
  int                 discontinuity_rows;
  int                 jump_rows;
  int                 latency_checks;
  int                 latency_errors;
  int                 ecc_single_pulses;
  int                 ecc_double_pulses;
  int                 out_of_sync_pulses;
  int                 link_error_pulses;
  int                 bx_errors;
  int                 reference_bx_errors;
  bit                 check_reference_bx;
  logic     [BxW-1:0] zero_row_bx;
  bit                 mapping_on;
  int                 mapping_checks;
  int                 mapping_errors;
  int                 restart_pulses;
  int                 restart_cycles;
  int                 timeout_pulses;
  int                 seu_pulses;
  int                 out_of_range_pulses;
  int                 out_of_sync_flags   [NumLinks];
  int                 flag_errors;
  int                 inject_rows;
  rx_stub_t           word_at_tick        [NumLinks];
  logic     [BxW-1:0] bx_at_tick;

  initial begin
    passed = 0;
    failed = 0;
    monitor_on = 1'b0;
    previous_common = -1;
    unmasked_misplaced = 0;
    inconsistent_rows = 0;
    discontinuity_rows = 0;
    jump_rows = 0;
    latency_checks = 0;
    latency_errors = 0;
    ecc_single_pulses = 0;
    ecc_double_pulses = 0;
    out_of_sync_pulses = 0;
    link_error_pulses = 0;
    bx_errors = 0;
    reference_bx_errors = 0;
    check_reference_bx = 1'b0;
    mapping_on = 1'b0;
    mapping_checks = 0;
    mapping_errors = 0;
    out_of_range_pulses = 0;
    flag_errors = 0;
    inject_rows = 0;
    for (int link = 0; link < NumLinks; link++) begin
      out_of_sync_flags[link] = 0;
      errored_rows[link] = 0;
      masked_rows[link] = 0;
      exempt[link] = 1'b0;
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      if (ecc_single) ecc_single_pulses++;
      if (ecc_double) ecc_double_pulses++;
      if (out_of_sync) out_of_sync_pulses++;
      if (out_of_range) out_of_range_pulses++;
      // a row's flag marks the errored word that declares its link out of sync
      if (aligned.strobe) begin
        for (int link = 0; link < NumLinks; link++) begin
          if (aligned.out_of_sync[link]) begin
            out_of_sync_flags[link]++;
            if (aligned.row[link].status != StatusErrored && !inject.replace[link]) flag_errors++;
          end
        end
        if (aligned.row[InjectLink] == InjectWord) inject_rows++;
      end
      if (link_error) link_error_pulses++;
      if (timeout) timeout_pulses++;
      if (seu) seu_pulses++;
      if (rx.restart_req != '0) begin
        restart_cycles++;
        if (rx.restart_req == '1) restart_pulses++;
      end

      if (check_reference_bx) begin
        if (stat.reference_bx != zero_row_bx) reference_bx_errors++;
        check_reference_bx = 1'b0;
      end

      if (aligned.strobe && monitor_on) begin
        int common;
        common = -1;
        if (aligned.bx != bx_at_tick) bx_errors++;
        if (aligned.row[MisplacedLink].status != StatusMasked) unmasked_misplaced++;
        for (int link = 0; link < NumLinks; link++) begin
          aligned_word_t word;
          int            link_crossing;
          word = aligned.row[link];
          link_crossing = int'(word.stub[11:0]);
          if (word.status == StatusMasked) begin
            masked_rows[link]++;
            continue;
          end
          if (word.status == StatusErrored) begin
            errored_rows[link]++;
            continue;
          end
          if (exempt[link]) continue;
          if (word.stub != link_stub(
                  link, link_crossing
              ) || word.status != (stub_valid(
                  word.stub
              ) ? StatusValid : StatusEmpty)) begin
            inconsistent_rows++;
          end
          if (common < 0) begin
            common = link_crossing;
          end else if (common != link_crossing) begin
            inconsistent_rows++;
          end

          // a link with total delay 0 shows the word it took in the tick before
          if (stat.delay[link] == '0 && stat.link_state[link] == 2'd1) begin
            latency_checks++;
            if (word.stub != word_at_tick[link].stub) latency_errors++;
          end
        end
        if (aligned.discontinuity) discontinuity_rows++;
        if (common >= 0 && previous_common >= 0 && common != modulo(previous_common + 1)) begin
          if (!aligned.discontinuity) jump_rows++;
        end
        if (common == 0) begin
          zero_row_bx = aligned.bx;
          check_reference_bx = 1'b1;
        end
        previous_common = common;
      end

      // the words and crossing counter of the tick cycle, for the row of the next strobe
      if (u_dut.tick) begin
        for (int link = 0; link < NumLinks; link++) word_at_tick[link] = rx.word[link];
        bx_at_tick = timing.bx;
      end
    end
  end

  // every row: its bx less its aligned crossing is the reference bx
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n || !aligned.strobe || !mapping_on) continue;
      for (int link = 0; link < NumLinks; link++) begin
        aligned_word_t word;
        word = aligned.row[link];
        if (exempt[link] || word.status == StatusMasked || word.status == StatusErrored) continue;
        mapping_checks++;
        if (int'(stat.reference_bx) != modulo(int'(aligned.bx) - int'(word.stub[11:0]))) begin
          mapping_errors++;
        end
        break;
      end
    end
  end

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

  task automatic wait_crossings(input int count);
    repeat (2 * count) @(posedge clk);
  endtask

  task automatic wait_aligned(input int limit);
    int waited;
    waited = 0;
    while (!(stat.state == 2'd2 && stat.done) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // the tick word of the crossing from which the realign-all shows done, M + 20
  task automatic wait_done(input int limit);
    int waited;
    waited = 0;
    @(negedge clk);
    while (!(stat.state == 2'd2 && stat.done) && waited < 2 * limit) begin
      @(negedge clk);
      waited++;
    end
    done_word = tick_word();
  endtask

  // a realign-all on clean links ends an orbit after the latest first marker from E on
  task automatic check_done(input bit taking_part[NumLinks], input string what);
    end_word = measure_end_word(measure_word, taking_part);
    check(stat.state == 2'd2 && stat.done, $sformatf("%s: realign-all done", what));
    check(done_word == end_word + 20, $sformatf(
          "%s: measurement from word %0d done at word %0d, expected %0d",
          what,
          measure_word,
          done_word,
          end_word + 20
          ));
  endtask

  task automatic wait_index(input int index);
    while (input_index < index) @(negedge clk);
  endtask

  // the first input index from index on at which a link of this phase sends its marker
  function automatic int next_marker(input int phase, input int index);
    return index + modulo(-(index + phase));
  endfunction

  // The state that the tick of word k sets shows from the edge that drives
  // word k + 1, when input_index has reached k + 2.
  function automatic int tick_word();
    return input_index - 2;
  endfunction

  // crossing E of the last measurement, shown by the status from the tick of E on
  int measure_word;

  initial begin
    logic [1:0] state_before;
    measure_word = -1;
    state_before = 2'd0;
    forever begin
      @(negedge clk);
      if (rst_n && stat.state == 2'd1 && state_before == 2'd0) measure_word = tick_word();
      state_before = rst_n ? stat.state : 2'd0;
    end
  end

  // With clean words from first on, a masked link of this phase is readmitted in the crossing
  // after the one that confirms its first marker, an orbit after it.
  function automatic int readmit_word(input int phase, input int first);
    return next_marker(phase, first) + orbit_length + 1;
  endfunction

  // crossing M of a measurement started in E on clean links: one orbit after the latest first
  // marker of a link that takes part, or the limit
  function automatic int measure_end_word(input int start, input bit taking_part[NumLinks]);
    int last;
    last = start;
    for (int link = 0; link < NumLinks; link++) begin
      if (taking_part[link] && next_marker(link_phase[link], start) > last) begin
        last = next_marker(link_phase[link], start);
      end
    end
    if (last + orbit_length + 1 < start + 2 * orbit_length + 2) return last + orbit_length + 1;
    return start + 2 * orbit_length + 2;
  endfunction

  // a Resync comes in a tick cycle
  task automatic pulse_resync();
    @(negedge clk);
    while (!u_dut.tick) @(negedge clk);
    timing.resync = 1'b1;
    @(negedge clk);
    timing.resync = 1'b0;
  endtask

  // first readmission of one searching link, by the word of its tick
  int watch_link = -1;
  int watch_word;
  int watch_delay;
  bit watch_out_of_range;

  task automatic watch(input int link);
    watch_word         = -1;
    watch_delay        = -1;
    watch_out_of_range = 1'b0;
    watch_link         = link;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n || watch_link < 0) continue;
      if (stat.link_state[watch_link] == 2'd2) watch_out_of_range = 1'b1;
      if (stat.link_state[watch_link] == 2'd1 && watch_word < 0) begin
        watch_word  = tick_word();
        watch_delay = int'(stat.delay[watch_link]);
      end
    end
  end

  int tb_arrival[NumLinks];
  bit all_locked[NumLinks];
  bit partly_locked[NumLinks];
  int arrival_shift;
  bit arrivals_consistent;
  bit straddles_low;
  bit straddles_high;
  int masked_before;
  int origin_step;
  int restart_index;
  int wrap_step;
  int measured_arrival[NumLinks];
  int readmit_before;
  int errored_before[NumLinks];
  int latest;
  int range_before;
  int slip_move;
  int slip_delay;
  int total_declarations;
  int total_flags;
  logic [BxW-1:0] reference_bx_before;
  int search_delay;
  int marker_index;
  int clean_from;
  int late_shift;
  int resync_word;
  int found_word;
  int restarts;

  // one readmission of the searching link, at the expected word and with its own delay
  task automatic check_search_readmit(input string what, input int expected_word);
    check(watch_word == expected_word, $sformatf(
          "%s: readmitted at word %0d, expected %0d", what, watch_word, expected_word));
    check(watch_delay == search_delay, $sformatf(
          "%s: delay %0d at readmission, expected %0d", what, watch_delay, search_delay));
    check_readmits_later(SearchLink, readmit_before + 1, what);
  endtask
  // the counters count one cycle after the tick of their event
  task automatic check_readmits_later(input int link, input int readmits, input string what);
    fork
      begin
        @(negedge clk);
        check(int'(stat.counter[link][AlignCntReadmit]) == readmits, $sformatf(
              "%s: link %0d readmitted %0d times, expected %0d",
              what,
              link,
              stat.counter[link][AlignCntReadmit],
              readmits
              ));
      end
    join_none
  endtask
  // a masked link is readmitted in the tick of word with this total delay, and not before
  task automatic expect_readmit(input int link, input int word, input int delay, input int readmits,
                                input string what);
    check(input_index <= word + 1, $sformatf(
          "%s: stimulus: readmission of link %0d still ahead", what, link));
    wait_index(word + 1);
    check(stat.link_state[link] != 2'd1, $sformatf(
          "%s: link %0d not readmitted before word %0d", what, link, word));
    wait_index(word + 2);
    check(stat.link_state[link] == 2'd1, $sformatf(
          "%s: link %0d readmitted at word %0d (state %0d)", what, link, word, stat.link_state[link]
          ));
    check(int'(stat.delay[link]) == delay, $sformatf(
          "%s: link %0d delay %0d, expected %0d", what, link, stat.delay[link], delay));
    check_readmits_later(link, readmits, what);
  endtask

  int done_word;
  int end_word;
  int start_word;
  int first_readmit;
  int second_readmit;
  int slip_index;
  int misplaced_found;
  int latest_marker;
  int search_arrival;
  int faults;
  int latest_readmit_before;
  int declarations_before;
  logic [7:0] err_in_span_before;

  task automatic check_alignment(input int offset, input string label);
    for (int link = 0; link < NumLinks; link++) begin
      if (expected_span[link]) begin
        check(stat.link_state[link] == 2'd1, $sformatf("%s: link %0d aligned", label, link));
        check(int'(stat.delay[link]) == expected_auto[link] + offset, $sformatf(
              "%s: link %0d delay %0d, expected %0d",
              label,
              link,
              stat.delay[link],
              expected_auto[link] + offset
              ));
        check(modulo(int'(stat.reference_arrival) - int'(stat.arrival[link])
              ) == expected_auto[link], $sformatf(
              "%s: link %0d reference minus arrival", label, link));
      end else begin
        check(stat.link_state[link] == 2'd2, $sformatf("%s: link %0d out of range", label, link));
      end
    end
    check(stat.masked == 16'h8000, $sformatf("%s: only link 15 masked (%h)", label, stat.masked));
    check(stat.out_of_range == 16'h8000, $sformatf(
          "%s: only link 15 out of range (%h)", label, stat.out_of_range));
  endtask

  // An orbit change applied in crossing A: the row of A comes through the old delays and
  // counts in the old orbit, every enabled link is masked from the row of A + 1, and the
  // row of A + 2 carries the discontinuity. The row of A - 1 has aligned crossing row_before.
  task automatic orbit_change(input int new_orbit, input int row_before, input string label);
    int old_orbit;
    int sync_before;
    int waited;
    bit aligned_before[NumLinks];

    old_orbit   = orbit_length;
    sync_before = out_of_sync_pulses;
    for (int link = 0; link < NumLinks; link++) begin
      aligned_before[link] = stat.link_state[link] == 2'd1;
    end

    // strobe of the row of A - 2, in crossing A - 1
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(aligned.strobe && aligned.row[0].status != StatusMasked &&
                 int'(aligned.row[0].stub[11:0]) == (row_before + old_orbit - 1) % old_orbit) &&
               waited < 4 * old_orbit);
    check(waited < 4 * old_orbit, $sformatf(
          "%s: row of aligned crossing %0d seen", label, row_before - 1));

    // a write takes effect from the first cycle of crossing A, which strobes the row of A - 1
    @(negedge clk);
    while (!timing.xing) @(negedge clk);
    cfg.orbit = BxW'(new_orbit);
    orbit_length = new_orbit;
    check(aligned.strobe && int'(aligned.row[0].stub[11:0]) == row_before, $sformatf(
          "%s: stimulus: orbit written in the crossing that strobes row %0d", label, row_before));
    @(posedge clk);

    for (int row = 0; row < 3; row++) begin
      do @(posedge clk); while (!aligned.strobe);
      check(aligned.discontinuity == (row == 2), $sformatf(
            "%s: row of A + %0d discontinuity %0d", label, row, aligned.discontinuity));
      for (int link = 0; link < NumLinks; link++) begin
        aligned_word_t word;
        word = aligned.row[link];
        if (row == 0 && aligned_before[link]) begin
          check(word.status == StatusValid || word.status == StatusEmpty, $sformatf(
                "%s: row of A, link %0d status %0d", label, link, word.status));
          check(int'(word.stub[11:0]) == (row_before + 1) % old_orbit, $sformatf(
                "%s: row of A, link %0d at crossing %0d, expected %0d",
                label,
                link,
                word.stub[11:0],
                (row_before + 1) % old_orbit
                ));
          check(!aligned.out_of_sync[link], $sformatf(
                "%s: row of A, link %0d not declared out of sync", label, link));
        end else begin
          check(word.status == StatusMasked, $sformatf(
                "%s: row of A + %0d, link %0d masked (status %0d)", label, row, link, word.status));
        end
      end
    end
    check(out_of_sync_pulses == sync_before, $sformatf("%s: no out-of-sync declaration", label));

    // the realign-all started by the new orbit
    wait_crossings(4);
    check(stat.state != 2'd2, $sformatf("%s: realign-all started", label));
    wait_done(3 * new_orbit);
    check_done(all_locked, label);
    wait_crossings(4);
    check(stat.state == 2'd2 && stat.done && !stat.timeout, $sformatf(
          "%s: realigned without timeout", label));
    for (int link = 0; link < NumLinks; link++) measured_arrival[link] = int'(stat.arrival[link]);
    compute_expected(measured_arrival, all_locked);
    for (int link = 0; link < NumLinks; link++) begin
      if (expected_span[link]) begin
        check(
            stat.link_state[link] == 2'd1 &&
                int'(stat.delay[link]) == expected_auto[link] + NewOffset,
            $sformatf(
            "%s: link %0d aligned with delay %0d, expected %0d",
            label,
            link,
            stat.delay[link],
            expected_auto[link] + NewOffset
            ));
      end
    end
  endtask

  initial begin
    rst_n = 1'b0;
    restart_pulses = 0;
    restart_cycles = 0;
    timeout_pulses = 0;
    seu_pulses = 0;
    for (int link = 0; link < NumLinks; link++) all_locked[link] = 1'b1;
    repeat (10) @(posedge clk);
    rst_n = 1'b1;

    // first alignment after reset
    for (int link = 0; link < NumLinks; link++) begin
      tb_arrival[link] = modulo(Base + ArrivalOffset[link]);
    end
    compute_expected(tb_arrival, all_locked);
    check(expected_auto[LatestLink] == InitialGuard, "stimulus: latest link has delay 2");
    check(!expected_span[MisplacedLink], "stimulus: misplaced link outside the span");

    wait_aligned(8 * Orbit);
    check(stat.state == 2'd2 && stat.done && !stat.timeout, "alignment done without timeout");

    // the arrival counter origin is free, so compare arrivals up to a constant
    arrival_shift = modulo(int'(stat.arrival[0]) - tb_arrival[0]);
    arrivals_consistent = 1'b1;
    straddles_low = 1'b0;
    straddles_high = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      if (modulo(int'(stat.arrival[link]) - tb_arrival[link]) != arrival_shift) begin
        arrivals_consistent = 1'b0;
      end
      if (link != MisplacedLink && stat.arrival[link] < 64) straddles_low = 1'b1;
      if (link != MisplacedLink && int'(stat.arrival[link]) >= Orbit - 64) straddles_high = 1'b1;
    end
    check(arrivals_consistent, "arrivals match the link model up to a constant");
    check(straddles_low && straddles_high, "arrivals straddle the orbit boundary");
    $display("arrival counter origin offset %0d, reference %0d", arrival_shift,
             stat.reference_arrival);
    check_alignment(0, "after reset");

    // the reference bx is valid as soon as alignment is done
    mapping_on = 1'b1;
    wait_crossings(2);
    check(mapping_checks > 0 && mapping_errors == 0, $sformatf(
          "reference bx names the row of aligned crossing 0 at once (%0d checks, %0d errors)",
          mapping_checks,
          mapping_errors
          ));

    // data of every aligned link for two orbits
    wait_crossings(4);
    monitor_on = 1'b1;
    wait_crossings(2 * Orbit);
    for (int link = 0; link < NumLinks; link++) begin
      check(errored_rows[link] == 0, $sformatf("steady: no errored rows on link %0d", link));
    end
    check(out_of_sync_pulses == 0 && link_error_pulses == 0, "steady: no error pulses");

    // the two latest links relock two crossings later and come back with delays 0 and 1
    @(negedge clk);
    restart_index = input_index;
    restart_until[LatestLink] = input_index + RestartCrossings;
    restart_until[SecondLink] = input_index + RestartCrossings;
    link_phase[LatestLink] = link_phase[LatestLink] - RelockShift;
    link_phase[SecondLink] = link_phase[SecondLink] - RelockShift;
    wait_crossings(RestartCrossings + 4);
    check(stat.masked[LatestLink] && stat.masked[SecondLink], "relock: both links masked");
    check(
        stat.counter[LatestLink][AlignCntOutOfSync] == 16'd1 &&
          stat.counter[SecondLink][AlignCntOutOfSync] == 16'd1,
        "relock: one out-of-sync each");
    // each one orbit after its first marker from the end of its restart
    first_readmit  = readmit_word(link_phase[LatestLink], restart_index + RestartCrossings);
    second_readmit = readmit_word(link_phase[SecondLink], restart_index + RestartCrossings);
    if (first_readmit <= second_readmit) begin
      expect_readmit(LatestLink, first_readmit, 0, 1, "relock");
      expect_readmit(SecondLink, second_readmit, 1, 1, "relock");
    end else begin
      expect_readmit(SecondLink, second_readmit, 1, 1, "relock");
      expect_readmit(LatestLink, first_readmit, 0, 1, "relock");
    end
    check(errored_rows[LatestLink] == 1 && errored_rows[SecondLink] == 1, $sformatf(
          "relock: one errored row at each declaration (%0d, %0d)",
          errored_rows[LatestLink],
          errored_rows[SecondLink]
          ));
    for (int link = 0; link < NumLinks; link++) begin
      if (link != LatestLink && link != SecondLink) begin
        check(errored_rows[link] == 0, $sformatf("relock: link %0d undisturbed", link));
      end
    end
    wait_crossings(Orbit / 2);
    check(latency_checks > 0 && latency_errors == 0, $sformatf(
          "delay 0 row one cycle after the receiver word (%0d checks, %0d errors)",
          latency_checks,
          latency_errors
          ));

    // single errors in the delay line are corrected
    @(negedge clk);
    for (int addr = 0; addr < DelayDepth; addr++) begin
      u_dut.g_link[EccLink].u_lane.u_ram.gen_tile[0].gen_macro.u_macro.flip_bit(addr, 3);
    end
    wait_crossings(Orbit / 4);
    check(ecc_single_pulses > 0, $sformatf("ecc: %0d corrected-error pulses", ecc_single_pulses));
    check(ecc_double_pulses == 0, "ecc: no uncorrectable errors");
    check(errored_rows[EccLink] == 0, "ecc: corrected words are clean");

    // a global offset change moves every delay and marks the row
    @(negedge clk);
    cfg.global_offset = GlobalOffsetW'(NewOffset);
    wait_crossings(Orbit / 4);
    check(discontinuity_rows == 1, $sformatf(
          "offset: %0d discontinuity rows after alignment", discontinuity_rows));
    expected_auto[LatestLink] = 0;
    expected_auto[SecondLink] = 1;
    check_alignment(NewOffset, "after offset change");

    // transmitter slips: by four the marker alone shows it, by one the crossing LSBs do
    @(negedge clk);
    masked_before = masked_rows[MarkerSlipLink];
    exempt[MarkerSlipLink] = 1'b1;
    slip_index = input_index;
    link_phase[MarkerSlipLink] = link_phase[MarkerSlipLink] - MarkerSlip;
    link_phase[CrossingSlipLink] = link_phase[CrossingSlipLink] - CrossingSlip;
    wait_crossings(2 * Orbit);
    // The slip by one ends the run with err_consecutive unreadable words, and the next run
    // confirms its first marker an orbit later. The slip by four moves the arrival to the new
    // marker an orbit after it, and the link is out of sync at the end of the next aligned orbit.
    wait_index(readmit_word(link_phase[CrossingSlipLink], slip_index + int'(cfg.err_consecutive)
               ) + 8);
    wait_index(next_marker(link_phase[MarkerSlipLink] + MarkerSlip, slip_index
               ) + Orbit + 2 * AlignSpan);
    exempt[MarkerSlipLink] = 1'b0;
    check(
        stat.counter[MarkerSlipLink][AlignCntOutOfSync] == 16'd1 &&
          stat.counter[CrossingSlipLink][AlignCntOutOfSync] == 16'd1,
        "slip: one out-of-sync declaration on each slipped link");
    check(stat.counter[MarkerSlipLink][AlignCntBc0Misplaced] != 16'd0,
          "slip: misplaced marker counted");
    check(errored_rows[CrossingSlipLink] == int'(cfg.err_consecutive), $sformatf(
          "slip by one: %0d errored rows before masking, expected %0d",
          errored_rows[CrossingSlipLink],
          cfg.err_consecutive
          ));
    check(errored_rows[MarkerSlipLink] > 0 && errored_rows[MarkerSlipLink] <= 3, $sformatf(
          "slip by four: %0d errored rows", errored_rows[MarkerSlipLink]));
    // its input run and new arrival were ready, so only the row after the declaration is masked
    check(masked_rows[MarkerSlipLink] - masked_before == 1, $sformatf(
          "slip by four: %0d masked rows, expected 1", masked_rows[MarkerSlipLink] - masked_before
          ));
    expected_auto[MarkerSlipLink]   = expected_auto[MarkerSlipLink] - MarkerSlip;
    expected_auto[CrossingSlipLink] = expected_auto[CrossingSlipLink] - CrossingSlip;
    check_alignment(NewOffset, "after slips");
    for (int link = 0; link < NumLinks; link++) begin
      if (link != MarkerSlipLink && link != CrossingSlipLink && link != LatestLink &&
          link != SecondLink) begin
        check(errored_rows[link] == 0, $sformatf("slip: link %0d undisturbed", link));
      end
    end

    // a disabled link is masked and comes back through the search
    @(negedge clk);
    cfg.link_enable[2] = 1'b0;
    wait_crossings(4);
    check(stat.link_state[2] == 2'd3 && stat.masked[2], "disable: link 2 disabled and masked");
    // enabled in crossing S, readmitted an orbit after its first marker from S on
    @(negedge clk);
    while (!timing.xing) @(negedge clk);
    readmit_before = int'(stat.counter[2][AlignCntReadmit]);
    cfg.link_enable[2] = 1'b1;
    expect_readmit(2, readmit_word(link_phase[2], input_index - 1), expected_auto[2] + NewOffset,
                   readmit_before + 1, "re-enable");
    check_alignment(NewOffset, "after re-enable");

    // a realign command with one link unlocked waits for the timeout
    for (int link = 0; link < NumLinks; link++) begin
      tb_arrival[link] = modulo(-link_phase[link]);
      partly_locked[link] = link != 4;
    end
    compute_expected(tb_arrival, partly_locked);
    @(negedge clk);
    rx.locked[4] = 1'b0;
    cfg.align_timeout = 16'd300;
    cfg.realign = 1'b1;
    @(negedge clk);
    cfg.realign = 1'b0;
    wait_crossings(4);
    check(stat.state == 2'd0 && !stat.done && stat.masked == '1,
          "realign: waiting for lock with every link masked");
    wait_crossings(310);
    check(stat.timeout && timeout_pulses == 1, "realign: timeout shown and pulsed once");
    rx.locked[4] = 1'b1;
    wait_done(3 * Orbit);
    check_done(partly_locked, "realign with timeout");
    // link 4 took no part, and its new run from E confirms its first marker an orbit later
    wait_crossings(4);
    wait_index(readmit_word(link_phase[4], measure_word) + 8);
    check_alignment(NewOffset, "after realign with timeout");
    check(stat.counter[4][AlignCntReadmit] == 16'd1,
          "realign: unlocked link 4 readmitted by search");

    // a re-phase restarts every receiver FIFO and realigns
    @(negedge clk);
    timing.rephase = 1'b1;
    @(negedge clk);
    timing.rephase = 1'b0;
    wait_crossings(4);
    check(restart_pulses == 1 && restart_cycles == 1, "rephase: one restart pulse to every link");
    check(stat.state != 2'd2, "rephase: realign-all started");
    wait_done(3 * Orbit);
    check_done(all_locked, "rephase");
    wait_crossings(4);
    check(stat.state == 2'd2 && stat.done && !stat.timeout, "rephase: realigned without timeout");
    check_alignment(NewOffset, "after rephase");

    // an upset in one copy of a lane's control state is voted out
    check(seu_pulses == 0, "no voter mismatch before the upset");
    @(negedge clk);
    force u_dut.g_link[1].u_lane.u_state.copy_q[1] = '1;
    @(negedge clk);
    release u_dut.g_link[1].u_lane.u_state.copy_q[1];
    wait_crossings(8);
    check(seu_pulses > 0, "upset: voter mismatch reported");
    check(errored_rows[1] == 0 && stat.link_state[1] == 2'd1, "upset: link 1 undisturbed");

    // a crossing-counter reset shows in the reference bx with the next row
    @(negedge clk);
    reference_bx_before = stat.reference_bx;
    origin_step = crossing + 1 + Orbit / 3;
    bx_origin = bx_origin + origin_step;
    wait_crossings(3);
    check(
        stat.reference_bx == BxW'(modulo(int'(reference_bx_before) - origin_step)), $sformatf(
        "crossing-counter reset: reference bx %0d, was %0d", stat.reference_bx, reference_bx_before
        ));
    wait_crossings(8);
    check(mapping_errors == 0, $sformatf(
          "reference bx follows every row (%0d checks, %0d errors)", mapping_checks, mapping_errors
          ));

    // an orbit that is no multiple of four: the input run goes on through the marker word
    @(negedge clk);
    mapping_on = 1'b0;
    monitor_on = 1'b0;
    orbit_length = OddOrbit;
    cfg.orbit = BxW'(OddOrbit);
    for (int link = 0; link < NumLinks; link++) begin
      tb_arrival[link] = modulo(-link_phase[link]);
    end
    compute_expected(tb_arrival, all_locked);
    wait_crossings(4);
    wait_done(3 * OddOrbit);
    check_done(all_locked, "odd orbit");
    wait_crossings(4);
    check_alignment(NewOffset, "odd orbit");
    previous_common = -1;
    monitor_on = 1'b1;
    mapping_on = 1'b1;
    while (modulo(
        input_index + link_phase[OddRestartLink]
    ) != OddRestartCrossing) begin
      @(negedge clk);
    end
    readmit_before = int'(stat.counter[OddRestartLink][AlignCntReadmit]);
    restart_index = input_index;
    restart_until[OddRestartLink] = restart_index + RestartCrossings;
    wait_crossings(RestartCrossings + 4);
    check(stat.masked[OddRestartLink], "odd orbit: restarted link masked");
    // The new run starts mid-orbit, and its first marker follows a word whose crossing LSBs
    // are not 11, so only the wrap rule makes it readable. A miss would cost an orbit.
    expect_readmit(OddRestartLink, readmit_word(
                   link_phase[OddRestartLink], restart_index + RestartCrossings),
                   expected_auto[OddRestartLink] + NewOffset, readmit_before + 1, "odd orbit");
    check_alignment(NewOffset, "odd orbit after restart");
    check(mapping_errors == 0, $sformatf(
          "odd orbit: reference bx follows every row (%0d checks, %0d errors)",
          mapping_checks,
          mapping_errors
          ));

    check(unmasked_misplaced == 0, "misplaced link masked in every row");
    check(inconsistent_rows == 0, $sformatf(
          "rows consistent across links (%0d bad)", inconsistent_rows));
    check(jump_rows == 0, $sformatf("aligned crossing continuous (%0d jumps)", jump_rows));
    check(bx_errors == 0, "aligned bx follows the crossing");
    check(reference_bx_errors == 0, "reference bx taken at aligned crossing 0");
    check(stat.counter[0][AlignCntErrored] == 16'd0, "no errored words counted on link 0");

    // reference on the orbit length wraps to 0
    @(negedge clk);
    monitor_on = 1'b0;
    mapping_on = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      tb_arrival[link] = modulo(-link_phase[link]);
    end
    compute_expected(tb_arrival, all_locked);
    arrival_shift = modulo(int'(stat.arrival[0]) - tb_arrival[0]);
    wrap_step = modulo(-(expected_reference + arrival_shift));
    for (int link = 0; link < NumLinks; link++) begin
      link_phase[link] = link_phase[link] - wrap_step;
    end
    cfg.realign = 1'b1;
    @(negedge clk);
    cfg.realign = 1'b0;
    wait_crossings(4);
    wait_done(3 * OddOrbit);
    check_done(all_locked, "wrap");
    wait_crossings(4);
    check(stat.state == 2'd2 && stat.done && !stat.timeout, "wrap: realigned without timeout");
    for (int link = 0; link < NumLinks; link++) begin
      measured_arrival[link] = int'(stat.arrival[link]);
    end
    arrival_shift = modulo(measured_arrival[0] + link_phase[0]);
    arrivals_consistent = 1'b1;
    for (int link = 0; link < NumLinks; link++) begin
      if (modulo(measured_arrival[link] + link_phase[link]) != arrival_shift) begin
        arrivals_consistent = 1'b0;
      end
    end
    check(arrivals_consistent, "wrap: arrivals match the link model up to a constant");
    compute_expected(measured_arrival, all_locked);
    check(expected_reference == 0, $sformatf(
          "stimulus: reference %0d from the measured arrivals, expected the wrap to 0",
          expected_reference
          ));
    check(int'(stat.reference_arrival) == expected_reference, $sformatf(
          "wrap: reference %0d, expected %0d", stat.reference_arrival, expected_reference));
    check_alignment(NewOffset, "wrap");

    // pattern words replace one link's word in the output row for exactly the rows driven
    @(negedge clk);
    while (!timing.xing) @(negedge clk);
    inject.row[InjectLink] = InjectWord;
    inject.replace[InjectLink] = 1'b1;
    wait_crossings(InjectRows);
    @(negedge clk);
    inject.replace[InjectLink] = 1'b0;
    inject.row[InjectLink] = '0;
    wait_crossings(4);
    check(inject_rows == InjectRows, $sformatf(
          "inject: %0d rows carry the pattern word, expected %0d", inject_rows, InjectRows));
    check(stat.link_state[InjectLink] == 2'd1, "inject: link state untouched");

    // a link in PRBS mode is masked like a disabled link and comes back through the search
    for (int link = 0; link < NumLinks; link++) errored_before[link] = errored_rows[link];
    readmit_before = int'(stat.counter[PrbsLink][AlignCntReadmit]);
    monitor_on = 1'b1;
    previous_common = -1;
    @(negedge clk);
    cfg.prbs_enable[PrbsLink] = 1'b1;
    wait_crossings(4);
    check(stat.link_state[PrbsLink] == 2'd3 && stat.masked[PrbsLink],
          "prbs: link masked and shown disabled");
    wait_crossings(Orbit / 2);
    check(masked_rows[PrbsLink] > 0, "prbs: masked rows delivered");
    @(negedge clk);
    while (!timing.xing) @(negedge clk);
    cfg.prbs_enable[PrbsLink] = 1'b0;
    expect_readmit(PrbsLink, readmit_word(link_phase[PrbsLink], input_index - 1),
                   expected_auto[PrbsLink] + NewOffset, readmit_before + 1,
                   "prbs: after leaving PRBS mode");
    for (int link = 0; link < NumLinks; link++) begin
      if (link != PrbsLink) begin
        check(errored_rows[link] == errored_before[link], $sformatf(
              "prbs: link %0d undisturbed", link));
      end
    end
    check(inconsistent_rows == 0, "prbs: rows consistent across links");
    monitor_on = 1'b0;

    // guard 0: the latest link gets delay 0
    @(negedge clk);
    cfg.guard = '0;
    tb_guard = 0;
    cfg.realign = 1'b1;
    @(negedge clk);
    cfg.realign = 1'b0;
    wait_crossings(4);
    wait_done(3 * OddOrbit);
    check_done(all_locked, "guard 0");
    wait_crossings(4);
    for (int link = 0; link < NumLinks; link++) measured_arrival[link] = int'(stat.arrival[link]);
    compute_expected(measured_arrival, all_locked);
    latest = -1;
    for (int link = 0; link < NumLinks; link++) begin
      if (expected_span[link] && expected_auto[link] == 0) latest = link;
    end
    check(latest >= 0, "guard 0: a link with automatic delay 0");
    check_alignment(NewOffset, "guard 0");
    if (latest < 0) latest = LatestLink;

    // lock loss and return with unchanged timing: readmitted at guard 0
    readmit_before = int'(stat.counter[latest][AlignCntReadmit]);
    range_before   = out_of_range_pulses;
    @(negedge clk);
    restart_index = input_index;
    restart_until[latest] = input_index + RestartCrossings;
    wait_crossings(RestartCrossings + 4);
    check(stat.masked[latest], "guard 0, same timing: latest link masked after its restart");
    expect_readmit(latest, readmit_word(link_phase[latest], restart_index + RestartCrossings),
                   NewOffset, readmit_before + 1, "guard 0, same timing");
    check(out_of_range_pulses == range_before, "guard 0, same timing: no out-of-range pulse");

    // a return one crossing later stays masked and out of range, and is counted once
    @(negedge clk);
    restart_index = input_index;
    restart_until[latest] = input_index + RestartCrossings;
    link_phase[latest] = link_phase[latest] - 1;
    found_word = readmit_word(link_phase[latest], restart_index + RestartCrossings);
    wait_index(found_word + 1);
    check(stat.link_state[latest] == 2'd0, $sformatf(
          "guard 0, late return: masked before its arrival is confirmed (state %0d)",
          stat.link_state[latest]
          ));
    wait_index(found_word + 2);
    check(stat.link_state[latest] == 2'd2 && stat.masked[latest] && stat.out_of_range[latest],
          "guard 0, late return: masked and out of range");
    check(out_of_range_pulses == range_before + 1, $sformatf(
          "guard 0, late return: %0d out-of-range pulses, expected 1",
          out_of_range_pulses - range_before
          ));
    for (int link = 0; link < NumLinks; link++) begin
      if (link != latest && link != MisplacedLink) begin
        check(stat.link_state[link] == 2'd1, $sformatf(
              "guard 0, late return: link %0d aligned", link));
      end
    end

    // back at its old timing the link is found in range and readmitted
    @(negedge clk);
    restart_index = input_index;
    restart_until[latest] = input_index + RestartCrossings;
    link_phase[latest] = link_phase[latest] + 1;
    expect_readmit(latest, readmit_word(link_phase[latest], restart_index + RestartCrossings),
                   NewOffset, readmit_before + 2, "guard 0, old timing");
    check_alignment(NewOffset, "guard 0 after the late return");

    // guards 0 to 3 with a skew of 63 crossings, the largest span
    for (int guard = 0; guard <= AlignGuardMax; guard++) begin
      @(negedge clk);
      for (int link = 0; link < NumLinks; link++) begin
        if (link != MisplacedLink) link_phase[link] = link_phase[0] - (link == SkewLink ? 63 : 0);
      end
      cfg.guard = AlignGuardW'(guard);
      tb_guard = guard;
      cfg.realign = 1'b1;
      @(negedge clk);
      cfg.realign = 1'b0;
      wait_crossings(4);
      wait_done(3 * OddOrbit);
      check_done(all_locked, $sformatf("skew 63, guard %0d", guard));
      wait_crossings(4);
      for (int link = 0; link < NumLinks; link++) begin
        measured_arrival[link] = int'(stat.arrival[link]);
      end
      compute_expected(measured_arrival, all_locked);
      check(expected_auto[SkewLink] == guard && expected_auto[0] == 63 + guard, $sformatf(
            "stimulus: skew 63 at guard %0d gives delays %0d and %0d",
            guard,
            expected_auto[SkewLink],
            expected_auto[0]
            ));
      check_alignment(NewOffset, $sformatf("skew 63, guard %0d", guard));
      check(int'(stat.delay[0]) == 63 + guard + NewOffset, $sformatf(
            "skew 63, guard %0d: link 0 total delay %0d", guard, stat.delay[0]));
    end

    // orbit changes: a row of A beyond the new length, and A at the last crossing of the old orbit
    orbit_change(ShortOrbit, OddOrbit - 100, "shorter orbit");
    orbit_change(Orbit, ShortOrbit - 2, "longer orbit");

    // every out-of-sync declaration flagged in its row
    total_declarations = 0;
    total_flags = 0;
    for (int link = 0; link < NumLinks; link++) begin
      total_declarations += int'(stat.counter[link][AlignCntOutOfSync]);
      total_flags += out_of_sync_flags[link];
    end
    check(total_flags == total_declarations && total_flags > 0, $sformatf(
          "out-of-sync flags: %0d rows flagged, %0d declarations", total_flags, total_declarations
          ));
    check(flag_errors == 0, $sformatf(
          "out-of-sync flags only on errored words (%0d bad)", flag_errors));

    // a link that a realign-all reports out of range stays so while its arrival stays confirmed
    @(negedge clk);
    for (int link = 0; link < NumLinks; link++) begin
      if (link != MisplacedLink) link_phase[link] = link_phase[0] - RangeArrival[link];
    end
    cfg.guard = AlignGuardW'(RangeGuard);
    tb_guard = RangeGuard;
    cfg.realign = 1'b1;
    @(negedge clk);
    cfg.realign = 1'b0;
    wait_crossings(4);
    wait_done(3 * orbit_length);
    check_done(all_locked, "recorded outside the span");
    check(
        stat.link_state[RangeLink] == 2'd2 && stat.masked[RangeLink] &&
              stat.out_of_range[RangeLink],
        "recorded outside the span: out of range at done");
    readmit_before = int'(stat.counter[RangeLink][AlignCntReadmit]);
    wait_crossings(4);
    for (int link = 0; link < NumLinks; link++) measured_arrival[link] = int'(stat.arrival[link]);
    compute_expected(measured_arrival, all_locked);
    check(!expected_span[RangeLink] && expected_auto[RangeLink] <= AlignSkewMax + RangeGuard,
          $sformatf(
          "stimulus: link %0d outside the span with automatic delay %0d",
          RangeLink,
          expected_auto[RangeLink]
          ));
    wait_crossings(2 * orbit_length);
    check(
        stat.link_state[RangeLink] == 2'd2 && stat.masked[RangeLink] &&
              stat.out_of_range[RangeLink],
        $sformatf(
        "recorded outside the span: still out of range two orbits later (state %0d)",
        stat.link_state[RangeLink]
        ));
    check(int'(stat.counter[RangeLink][AlignCntReadmit]) == readmit_before, $sformatf(
          "recorded outside the span: %0d readmissions",
          int'(stat.counter[RangeLink][AlignCntReadmit]) - readmit_before
          ));

    // A transmitter slip by four crossings moves the marker. The first marker crossing without
    // it takes the confirmation away, and the next one makes the moved marker the arrival, which
    // is confirmed in range an orbit after the first moved marker.
    @(negedge clk);
    range_before = out_of_range_pulses;
    slip_index = input_index;
    link_phase[RangeLink] = link_phase[RangeLink] + MarkerSlip;
    expect_readmit(RangeLink, readmit_word(link_phase[RangeLink], slip_index),
                   expected_auto[RangeLink] + MarkerSlip + NewOffset, readmit_before + 1,
                   "slip by four into range");
    slip_move  = modulo(int'(stat.arrival[RangeLink]) - measured_arrival[RangeLink]);
    slip_delay = modulo(int'(stat.reference_arrival) - int'(stat.arrival[RangeLink]));
    check(slip_move == modulo(-MarkerSlip) && slip_delay <= AlignSkewMax + RangeGuard, $sformatf(
          "stimulus: slip moves link %0d by %0d to an automatic delay of %0d",
          RangeLink,
          slip_move,
          slip_delay
          ));
    check(stat.link_state[RangeLink] == 2'd1, $sformatf(
          "slip by %0d into range: aligned (state %0d)", MarkerSlip, stat.link_state[RangeLink]));
    check(int'(stat.delay[RangeLink]) == expected_auto[RangeLink] + MarkerSlip + NewOffset,
          $sformatf(
          "slip by %0d into range: delay %0d, expected %0d",
          MarkerSlip,
          stat.delay[RangeLink],
          expected_auto[RangeLink] + MarkerSlip + NewOffset
          ));
    check(out_of_range_pulses == range_before, "slip by four into range: no out-of-range pulse");

    // the alignment that the searches below return to
    arrival_shift = modulo(int'(stat.arrival[0]) + link_phase[0]);
    for (int link = 0; link < NumLinks; link++) begin
      tb_arrival[link] = modulo(arrival_shift - link_phase[link]);
    end
    compute_expected(tb_arrival, all_locked);
    search_delay = expected_auto[SearchLink] + NewOffset;
    check_alignment(NewOffset, "before the search faults");

    // A marker corrupted four crossings after the first real one is a single other marker, and
    // the next real marker confirms the arrival.
    @(negedge clk);
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    range_before = out_of_range_pulses;
    marker_index = next_marker(link_phase[SearchLink], input_index + orbit_length);
    clean_from = marker_index - orbit_length + 2 * NearMarker;
    restart_until[SearchLink] = clean_from;
    word_fault[SearchLink][marker_index+NearMarker] = FaultMarker;
    wait_crossings(4);
    check(stat.masked[SearchLink], "near marker: link masked by its restart");
    watch(SearchLink);
    wait_index(marker_index + orbit_length + 8);
    check_search_readmit("near marker", marker_index + orbit_length + 1);
    check(!watch_out_of_range && out_of_range_pulses == range_before,
          "near marker: never out of range");

    // a marker corrupted far out of range is never confirmed, so it is never found out of range
    @(negedge clk);
    check(modulo(expected_reference - tb_arrival[SearchLink] - FarMarker) > AlignSkewMax + tb_guard,
          "stimulus: far marker out of range");
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    marker_index = next_marker(link_phase[SearchLink], input_index + orbit_length);
    restart_until[SearchLink] = marker_index - 2 * NearMarker;
    word_fault[SearchLink][marker_index+FarMarker] = FaultMarker;
    wait_crossings(4);
    check(stat.masked[SearchLink], "far marker: link masked by its restart");
    watch(SearchLink);
    wait_index(marker_index + orbit_length + 8);
    check_search_readmit("far marker", marker_index + orbit_length + 1);
    check(!watch_out_of_range && out_of_range_pulses == range_before,
          "far marker: never out of range");

    // a lost first marker leaves the run without an arrival until the next marker, which is
    // confirmed an orbit later
    @(negedge clk);
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    marker_index = next_marker(link_phase[SearchLink], input_index + orbit_length);
    restart_until[SearchLink] = marker_index - 2 * NearMarker;
    word_fault[SearchLink][marker_index] = FaultMarker;
    wait_crossings(4);
    check(stat.masked[SearchLink], "lost marker: link masked by its restart");
    watch(SearchLink);
    wait_index(marker_index + 2 * orbit_length + 8);
    check_search_readmit("lost marker", marker_index + 2 * orbit_length + 1);

    // A lost first marker and a marker corrupted FakeLead crossings before the next real one:
    // the corrupted marker gives the arrival, the real marker becomes the arrival an orbit later
    // and is confirmed in the orbit after that. The delay of the corrupted marker is in range,
    // and the link must never be readmitted with it.
    @(negedge clk);
    check(modulo(-FakeLead) % 4 == 0, "stimulus: corrupted marker on crossing LSBs 00");
    check(search_delay - NewOffset + FakeLead <= AlignSkewMax + tb_guard,
          "stimulus: corrupted marker gives a delay in range");
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    range_before = out_of_range_pulses;
    marker_index = next_marker(link_phase[SearchLink], input_index + orbit_length);
    restart_until[SearchLink] = marker_index - 2 * NearMarker;
    word_fault[SearchLink][marker_index] = FaultMarker;
    word_fault[SearchLink][marker_index+orbit_length-FakeLead] = FaultMarker;
    wait_crossings(4);
    check(stat.masked[SearchLink], "lost and corrupted marker: link masked by its restart");
    watch(SearchLink);
    wait_index(marker_index + 2 * orbit_length + 8);
    check_search_readmit("lost and corrupted marker", marker_index + 2 * orbit_length + 1);
    check(!watch_out_of_range && out_of_range_pulses == range_before,
          "lost and corrupted marker: never out of range");

    // no verdict in a crossing whose word is errored for the search, so a status error in the
    // crossing of the readmission puts it one crossing later
    @(negedge clk);
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    clean_from = input_index + 4 * NearMarker;
    restart_until[SearchLink] = clean_from;
    found_word = readmit_word(link_phase[SearchLink], clean_from);
    word_fault[SearchLink][found_word] = FaultStatus;
    wait_crossings(4);
    expect_readmit(SearchLink, found_word + 1, search_delay, readmit_before + 1,
                   "errored word in the readmission crossing");

    // Resyncs every quarter orbit leave a masked link searching. Link 15 is out of range, so a
    // Resync in R restarts its search with the word of R + 2, and it is found out of range again
    // an orbit after its first marker from there. The Resyncs in between find it masked.
    @(negedge clk);
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    declarations_before = out_of_sync_pulses;
    range_before = out_of_range_pulses;
    clean_from = input_index + 4 * NearMarker;
    restart_until[SearchLink] = clean_from;
    wait_crossings(4);
    check(stat.masked[SearchLink], "resyncs: link masked by its restart");
    watch(SearchLink);
    found_word = -1;
    restarts   = 0;
    for (int pulse = 0; pulse < 2 * ResyncsPerOrbit; pulse++) begin
      pulse_resync();
      resync_word = tick_word();
      check((stat.link_state[MisplacedLink] == 2'd2) == (found_word <= resync_word), $sformatf(
            "resyncs: link 15 state %0d in the crossing after the Resync of word %0d",
            stat.link_state[MisplacedLink],
            resync_word
            ));
      if (found_word <= resync_word) begin
        found_word = readmit_word(link_phase[MisplacedLink], resync_word + 2);
        restarts++;
      end
      wait_crossings(orbit_length / ResyncsPerOrbit - 1);
    end
    wait_index(readmit_word(link_phase[SearchLink], clean_from) + 8);
    check_search_readmit("resyncs", readmit_word(link_phase[SearchLink], clean_from));
    check(out_of_sync_pulses == declarations_before + 1, $sformatf(
          "resyncs: %0d out-of-sync declarations, expected only the restart",
          out_of_sync_pulses - declarations_before
          ));
    wait_index(found_word + 8);
    check(stat.link_state[MisplacedLink] == 2'd2 && out_of_range_pulses == range_before + restarts,
          $sformatf(
          "resyncs: link 15 found out of range after each of its %0d restarts (%0d pulses)",
          restarts,
          out_of_range_pulses - range_before
          ));
    check_alignment(NewOffset, "after the resyncs");

    // a return one crossing past the reference is found out of range once its arrival is confirmed
    @(negedge clk);
    range_before = out_of_range_pulses;
    late_shift = expected_auto[SearchLink] + 1;
    clean_from = input_index + 4 * NearMarker;
    restart_until[SearchLink] = clean_from;
    link_phase[SearchLink] = link_phase[SearchLink] - late_shift;
    found_word = readmit_word(link_phase[SearchLink], clean_from);
    wait_index(found_word + 1);
    check(stat.link_state[SearchLink] == 2'd0, $sformatf(
          "late return: masked before its arrival is confirmed (state %0d)",
          stat.link_state[SearchLink]
          ));
    wait_index(found_word + 2);
    check(stat.link_state[SearchLink] == 2'd2 && stat.out_of_range[SearchLink],
          "late return: out of range");
    check(out_of_range_pulses == range_before + 1, $sformatf(
          "late return: %0d out-of-range pulses, expected 1", out_of_range_pulses - range_before));

    // A Resync restarts the search of both out-of-range links. Each is judged again an orbit
    // after its first marker from R + 2 on, and counted in its own crossing. Flipped crossing
    // LSBs in the crossing of the verdict on the searching link put it one crossing later.
    pulse_resync();
    resync_word = tick_word();
    found_word = readmit_word(link_phase[SearchLink], resync_word + 2);
    word_fault[SearchLink][found_word] = FaultCrossing;
    found_word++;
    misplaced_found = readmit_word(link_phase[MisplacedLink], resync_word + 2);
    wait_crossings(4);
    check(stat.link_state[SearchLink] == 2'd0 && !stat.out_of_range[SearchLink],
          "resync: out-of-range link searches again");
    check(stat.link_state[MisplacedLink] == 2'd0, "resync: link 15 searches again");
    wait_index(found_word + 1);
    check(stat.link_state[SearchLink] == 2'd0, $sformatf(
          "resync: its run and arrival dropped, not judged before its new arrival is confirmed (state %0d)",
          stat.link_state[SearchLink]
          ));
    wait_index((found_word > misplaced_found ? found_word : misplaced_found) + 2);
    check(stat.link_state[SearchLink] == 2'd2 && stat.link_state[MisplacedLink] == 2'd2, $sformatf(
          "resync: link %0d and link 15 out of range again", SearchLink));
    check(out_of_range_pulses == range_before + 1 + (found_word == misplaced_found ? 1 : 2),
          $sformatf(
          "resync: counted again (%0d pulses after the late return)",
          out_of_range_pulses - range_before - 1
          ));

    // back at its old timing
    @(negedge clk);
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    clean_from = input_index + 4 * NearMarker;
    restart_until[SearchLink] = clean_from;
    link_phase[SearchLink] = link_phase[SearchLink] + late_shift;
    wait_crossings(4);
    watch(SearchLink);
    wait_index(readmit_word(link_phase[SearchLink], clean_from) + 8);
    check_search_readmit("old timing", readmit_word(link_phase[SearchLink], clean_from));
    watch_link = -1;
    check_alignment(NewOffset, "after the late return");

    // In a realign-all, a marker corrupted four crossings before the real one of the latest
    // link gives its first arrival. The real marker becomes the arrival an orbit later and is
    // confirmed an orbit after it, so the measurement ends as on clean links.
    latest = -1;
    for (int link = 0; link < NumLinks; link++) begin
      if (expected_span[link] && expected_auto[link] == tb_guard) latest = link;
    end
    check(latest >= 0, "stimulus: a latest link");
    if (latest < 0) latest = 0;
    check(modulo(-NearMarker) % 4 == 0, "stimulus: corrupted marker on crossing LSBs 00");
    while (modulo(input_index + link_phase[latest]) != orbit_length / 2) @(negedge clk);
    cfg.realign = 1'b1;
    @(negedge clk);
    cfg.realign = 1'b0;
    while (stat.state != 2'd1) @(negedge clk);
    start_word   = tick_word();
    marker_index = next_marker(link_phase[latest], input_index);
    check(marker_index - NearMarker > input_index, "stimulus: corrupted marker after E");
    word_fault[latest][marker_index-NearMarker] = FaultMarker;
    end_word = measure_end_word(start_word, all_locked);
    while (!(stat.state == 2'd2 && stat.done) && input_index < start_word + 3 * orbit_length) begin
      @(negedge clk);
    end
    done_word = tick_word();
    check(
        done_word == end_word + 20, $sformatf(
        "corrupted marker at realign-all: done at word %0d, expected %0d", done_word, end_word + 20
        ));
    wait_crossings(4);
    check(int'(stat.reference_arrival) == expected_reference, $sformatf(
          "corrupted marker at realign-all: reference %0d, expected %0d",
          stat.reference_arrival,
          expected_reference
          ));
    check_alignment(NewOffset, "realign-all with a corrupted marker");

    // Markers lost in two orbits in a row hold a link past the measurement limit of two
    // orbits. The realign-all goes on without it, and its search readmits it. The latest link
    // has a marker corrupted in crossing M and loses its marker in a marker crossing between M
    // and M + 20: its arrival stays, unconfirmed, so it is not admitted, and it is readmitted
    // with the same delay an orbit later.
    @(negedge clk);
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    latest_readmit_before = int'(stat.counter[latest][AlignCntReadmit]);
    while (modulo(input_index + link_phase[latest]) != orbit_length - LatestLead) @(negedge clk);
    cfg.realign = 1'b1;
    @(negedge clk);
    cfg.realign = 1'b0;
    while (stat.state != 2'd1) @(negedge clk);
    start_word = tick_word();
    end_word = start_word + 2 * orbit_length + 2;
    marker_index = next_marker(link_phase[SearchLink], start_word);
    check(marker_index > input_index, "stimulus: first marker of the held link still ahead");
    word_fault[SearchLink][marker_index] = FaultMarker;
    word_fault[SearchLink][marker_index+orbit_length] = FaultMarker;
    // no marker entering in M to M + 20 gives an arrival
    search_arrival = marker_index + 2 * orbit_length;
    if (search_arrival >= end_word && search_arrival <= end_word + 20) begin
      search_arrival += orbit_length;
    end
    latest_marker = next_marker(link_phase[latest], end_word);
    check(latest_marker > end_word && latest_marker < end_word + 20,
          "stimulus: marker crossing of the latest link between M and M + 20");
    word_fault[latest][end_word] = FaultMarker;
    word_fault[latest][latest_marker] = FaultMarker;
    while (!(stat.state == 2'd2 && stat.done) && input_index < start_word + 3 * orbit_length) begin
      @(negedge clk);
    end
    done_word = tick_word();
    check(done_word == end_word + 20, $sformatf(
          "measurement limit: done at word %0d, expected %0d", done_word, end_word + 20));
    check(
        int'(stat.reference_arrival) == expected_reference, $sformatf(
        "measurement limit: reference %0d, expected %0d", stat.reference_arrival, expected_reference
        ));
    check(stat.link_state[SearchLink] == 2'd0, "measurement limit: link left searching");
    check(stat.link_state[latest] == 2'd0,
          "marker lost between M and M + 20: latest link not admitted");
    expect_readmit(latest, latest_marker + orbit_length + 1, tb_guard + NewOffset,
                   latest_readmit_before + 1, "marker lost between M and M + 20");
    expect_readmit(SearchLink, search_arrival + orbit_length + 1, search_delay, readmit_before + 1,
                   "measurement limit");
    check_alignment(NewOffset, "after the measurement limit");

    // Fewer than err_consecutive errored words in a row leave an aligned link aligned. As many
    // as err_consecutive take it out of sync and end its run, so its arrival is found afresh from
    // the next marker and confirmed an orbit later.
    @(negedge clk);
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    declarations_before = out_of_sync_pulses;
    marker_index = next_marker(link_phase[SearchLink], input_index + 2 * AlignSpan);
    for (int word = 1; word < int'(cfg.err_consecutive); word++) begin
      word_fault[SearchLink][marker_index-BurstGap-word] = FaultStatus;
    end
    wait_index(marker_index + 2 * AlignSpan);
    check(stat.link_state[SearchLink] == 2'd1 && out_of_sync_pulses == declarations_before,
          "one errored word short of err_consecutive: link stays aligned");
    @(negedge clk);
    marker_index = next_marker(link_phase[SearchLink], input_index + 2 * AlignSpan);
    for (int word = 1; word <= int'(cfg.err_consecutive); word++) begin
      word_fault[SearchLink][marker_index-BurstGap-word] = FaultStatus;
    end
    expect_readmit(SearchLink, marker_index + orbit_length + 1, search_delay, readmit_before + 1,
                   "err_consecutive errored words");
    check(out_of_sync_pulses == declarations_before + 1, $sformatf(
          "err_consecutive errored words: %0d out-of-sync declarations, expected 1",
          out_of_sync_pulses - declarations_before
          ));
    check_alignment(NewOffset, "after err_consecutive errored words");

    // err_in_span 0 acts as 1, so one errored word takes the link out of sync and ends its run
    @(negedge clk);
    while (!timing.xing) @(negedge clk);
    err_in_span_before = cfg.err_in_span;
    cfg.err_in_span = '0;
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    declarations_before = out_of_sync_pulses;
    marker_index = next_marker(link_phase[SearchLink], input_index + 2 * AlignSpan);
    word_fault[SearchLink][marker_index-BurstGap-1] = FaultStatus;
    expect_readmit(SearchLink, marker_index + orbit_length + 1, search_delay, readmit_before + 1,
                   "err_in_span 0");
    check(out_of_sync_pulses == declarations_before + 1, $sformatf(
          "err_in_span 0: %0d out-of-sync declarations, expected 1",
          out_of_sync_pulses - declarations_before
          ));
    @(negedge clk);
    while (!timing.xing) @(negedge clk);
    cfg.err_in_span = err_in_span_before;
    check_alignment(NewOffset, "after err_in_span 0");

    // a clear pulse of one cycle, from either source, empties the counters
    wait_crossings(2);
    check(
        stat.counter[SearchLink][AlignCntReadmit] != 16'd0 &&
              stat.counter[SearchLink][AlignCntOutOfSync] != 16'd0,
        "stimulus: counters of the search link counted before the clear");
    @(negedge clk);
    stat.counter_clear[SearchLink] = '1;
    @(negedge clk);
    stat.counter_clear[SearchLink] = '0;
    @(negedge clk);
    check(stat.counter[SearchLink] == '0, "one-cycle COUNTER_CLEAR: every counter of the link 0");
    check(stat.counter[latest][AlignCntReadmit] != 16'd0,
          "one-cycle COUNTER_CLEAR: counters of another link kept");
    cfg.clear_counters = 1'b1;
    @(negedge clk);
    cfg.clear_counters = 1'b0;
    @(negedge clk);
    check(stat.counter == '0, "one-cycle clear of every counter: all 0");

    check(unmasked_misplaced == 0, "misplaced link masked in every row");

    // After a core reset, links with random word faults at about 1e-3 are confirmed with the
    // clean ones, so the first realign-all ends an orbit after the latest first marker and admits
    // every link of the span. A marker lost on each of them afterwards takes none out of sync.
    monitor_on = 1'b0;
    mapping_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    cfg_reset_values();
    cfg.orbit       = BxW'(Orbit);
    cfg.guard       = AlignGuardW'(InitialGuard);
    cfg.prbs_enable = '0;
    orbit_length    = Orbit;
    tb_guard        = InitialGuard;
    for (int link = 0; link < NumLinks; link++) begin
      link_phase[link] = modulo(-(Base + ArrivalOffset[link]));
      restart_until[link] = 0;
      word_fault[link].delete();
    end
    foreach (NoisyLinks[index]) noisy[NoisyLinks[index]] = 1'b1;
    noise_markers = 1'b1;
    repeat (10) @(posedge clk);
    @(negedge clk);
    // a first word of a run with flipped crossing LSBs would cost the run, so the faults start
    // after the first measurement has started
    noise_from = input_index + 2 * RestartCrossings + 16;
    rst_n = 1'b1;
    wait_done(4 * Orbit);
    check_done(all_locked, "noisy links after reset");
    check(end_word < measure_word + 2 * orbit_length + 2, $sformatf(
          "noisy links after reset: measurement end %0d before its limit %0d",
          end_word,
          measure_word + 2 * orbit_length + 2
          ));
    faults = 0;
    foreach (NoisyLinks[index]) faults += noise_faults[NoisyLinks[index]];
    $display("noisy links after reset: %0d faults on links 1, 4, 7, 10, 13 up to done", faults);
    check(faults > 0, "noisy links after reset: faults injected");
    check(!stat.timeout, "noisy links after reset: no timeout");
    wait_crossings(4);
    for (int link = 0; link < NumLinks; link++) tb_arrival[link] = modulo(-link_phase[link]);
    compute_expected(tb_arrival, all_locked);
    check_alignment(0, "noisy links after reset");

    @(negedge clk);
    noise_markers = 1'b0;
    declarations_before = out_of_sync_pulses;
    for (int link = 0; link < NumLinks; link++) errored_before[link] = errored_rows[link];
    previous_common = -1;
    monitor_on = 1'b1;
    foreach (NoisyLinks[index]) begin
      word_fault[NoisyLinks[index]][next_marker(link_phase[NoisyLinks[index]], input_index+8)] =
          FaultMarker;
    end
    wait_crossings(2 * orbit_length);
    check(out_of_sync_pulses == declarations_before, $sformatf(
          "noisy links: %0d out-of-sync declarations", out_of_sync_pulses - declarations_before));
    foreach (NoisyLinks[index]) begin
      check(errored_rows[NoisyLinks[index]] > errored_before[NoisyLinks[index]], $sformatf(
            "noisy links: errored rows on link %0d", NoisyLinks[index]));
    end
    check_alignment(0, "noisy links two orbits after the lost markers");
    check(inconsistent_rows == 0, "noisy links: rows consistent across links");
    monitor_on = 1'b0;

    $display("rows: %0d delay-0 latency checks, %0d corrected-error pulses, %0d discontinuities",
             latency_checks, ecc_single_pulses, discontinuity_rows);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "aligner smoke test failed");
    end
    $finish;
  end

endmodule
