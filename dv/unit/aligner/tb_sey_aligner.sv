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
  localparam int WatchdogCycles = 140 * Orbit;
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
  bit flip_words[NumLinks][int];
  int input_index;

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
    end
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
        word = '0;
        word.present = 1'b1;
        if (input_index < restart_until[link]) begin
          word.restart = 1'b1;
        end else begin
          word.stub = link_stub(link, modulo(input_index + link_phase[link]));
          // a corrupted or lost marker in an otherwise clean word
          if (flip_words[link].exists(input_index)) word.stub[StubBc0Bit] = ~word.stub[StubBc0Bit];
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
  int measure_word;

  // one readmission of the searching link, at the expected word and with its own delay
  task automatic check_search_readmit(input string what, input int expected_word);
    check(watch_word == expected_word, $sformatf(
          "%s: readmitted at word %0d, expected %0d", what, watch_word, expected_word));
    check(watch_delay == search_delay, $sformatf(
          "%s: delay %0d at readmission, expected %0d", what, watch_delay, search_delay));
    check(int'(stat.counter[SearchLink][AlignCntReadmit]) == readmit_before + 1, $sformatf(
          "%s: one readmission", what));
  endtask
  int done_word;
  int end_word;
  int latest_readmit_before;
  int declarations_before;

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

    // strobe of the row of A - 1, in crossing A
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(aligned.strobe && aligned.row[0].status != StatusMasked &&
                 int'(aligned.row[0].stub[11:0]) == row_before) && waited < 4 * old_orbit);
    check(waited < 4 * old_orbit, $sformatf(
          "%s: row of aligned crossing %0d seen", label, row_before));
    @(negedge clk);
    cfg.orbit = BxW'(new_orbit);
    orbit_length = new_orbit;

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
    wait_aligned(3 * new_orbit);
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
    wait_crossings(Orbit + 2 * Orbit / 10);
    check(stat.link_state[LatestLink] == 2'd1 && stat.link_state[SecondLink] == 2'd1,
          "relock: both links readmitted within the clean orbit");
    check(stat.delay[LatestLink] == 7'd0, $sformatf(
          "relock: latest link delay %0d, expected 0", stat.delay[LatestLink]));
    check(stat.delay[SecondLink] == 7'd1, $sformatf(
          "relock: second link delay %0d, expected 1", stat.delay[SecondLink]));
    check(
        stat.counter[LatestLink][AlignCntReadmit] == 16'd1 &&
          stat.counter[SecondLink][AlignCntReadmit] == 16'd1,
        "relock: one readmission each");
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
    link_phase[MarkerSlipLink] = link_phase[MarkerSlipLink] - MarkerSlip;
    link_phase[CrossingSlipLink] = link_phase[CrossingSlipLink] - CrossingSlip;
    wait_crossings(2 * Orbit);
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
    @(negedge clk);
    cfg.link_enable[2] = 1'b1;
    wait_crossings(Orbit + 8);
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
    wait_aligned(3 * Orbit);
    wait_crossings(4);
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
    wait_aligned(3 * Orbit);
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
    wait_aligned(3 * OddOrbit);
    wait_crossings(4);
    check(stat.state == 2'd2 && stat.done, "odd orbit: realigned");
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
    // the clean run starts mid-orbit, so a run broken by the orbit wrap would
    // need most of another orbit
    wait_crossings(OddOrbit + 16);
    check(
        stat.link_state[OddRestartLink] == 2'd1 &&
          int'(stat.counter[OddRestartLink][AlignCntReadmit]) == readmit_before + 1,
        $sformatf("odd orbit: link %0d readmitted one orbit after clean data", OddRestartLink));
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
    wait_aligned(3 * OddOrbit);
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
    cfg.prbs_enable[PrbsLink] = 1'b0;
    wait_crossings(OddOrbit + 8);
    check(
        stat.link_state[PrbsLink] == 2'd1 &&
          int'(stat.counter[PrbsLink][AlignCntReadmit]) == readmit_before + 1,
        "prbs: readmitted after leaving PRBS mode");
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
    wait_aligned(3 * OddOrbit);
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
    restart_until[latest] = input_index + RestartCrossings;
    wait_crossings(RestartCrossings + 4);
    check(stat.masked[latest], "guard 0, same timing: latest link masked after its restart");
    wait_crossings(OddOrbit + 16);
    check(
        stat.link_state[latest] == 2'd1 &&
          int'(stat.counter[latest][AlignCntReadmit]) == readmit_before + 1,
        "guard 0, same timing: latest link readmitted");
    check(int'(stat.delay[latest]) == NewOffset, $sformatf(
          "guard 0, same timing: delay %0d, expected %0d", stat.delay[latest], NewOffset));
    check(out_of_range_pulses == range_before, "guard 0, same timing: no out-of-range pulse");

    // a return one crossing later stays masked and out of range, and is counted once
    @(negedge clk);
    restart_until[latest] = input_index + RestartCrossings;
    link_phase[latest] = link_phase[latest] - 1;
    wait_crossings(2 * OddOrbit + 16);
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
    restart_until[latest] = input_index + RestartCrossings;
    link_phase[latest] = link_phase[latest] + 1;
    wait_crossings(OddOrbit + 2 * RestartCrossings + 16);
    check(stat.link_state[latest] == 2'd1, "guard 0: readmitted at its old timing");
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
      wait_aligned(3 * OddOrbit);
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
    orbit_change(OddOrbit, ShortOrbit - 2, "longer orbit");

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

    // a link that a realign-all reports out of range stays so while its clean run goes on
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
    wait_aligned(3 * OddOrbit);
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
    wait_crossings(2 * OddOrbit);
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

    // a transmitter slip by four crossings moves the marker, which starts a new run, and its
    // arrival in range readmits the link
    @(negedge clk);
    range_before = out_of_range_pulses;
    link_phase[RangeLink] = link_phase[RangeLink] + MarkerSlip;
    wait_crossings(2 * OddOrbit);
    slip_move  = modulo(int'(stat.arrival[RangeLink]) - measured_arrival[RangeLink]);
    slip_delay = modulo(int'(stat.reference_arrival) - int'(stat.arrival[RangeLink]));
    check(slip_move == modulo(-MarkerSlip) && slip_delay <= AlignSkewMax + RangeGuard, $sformatf(
          "stimulus: slip moves link %0d by %0d to an automatic delay of %0d",
          RangeLink,
          slip_move,
          slip_delay
          ));
    check(
        stat.link_state[RangeLink] == 2'd1 &&
              int'(stat.counter[RangeLink][AlignCntReadmit]) == readmit_before + 1,
        $sformatf(
        "slip by %0d into range: readmitted once (state %0d)",
        MarkerSlip,
        stat.link_state[RangeLink]
        ));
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

    // A marker corrupted four crossings after the real one starts a new run, and so does the
    // next real marker. Its run would have reached one orbit three crossings after the
    // corrupted marker.
    @(negedge clk);
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    range_before = out_of_range_pulses;
    marker_index = next_marker(link_phase[SearchLink], input_index + orbit_length);
    clean_from = marker_index - orbit_length + 2 * NearMarker;
    restart_until[SearchLink] = clean_from;
    flip_words[SearchLink][marker_index+NearMarker] = 1'b1;
    wait_crossings(4);
    check(stat.masked[SearchLink], "near marker: link masked by its restart");
    watch(SearchLink);
    wait_index(marker_index + 2 * orbit_length + 8);
    check_search_readmit("near marker", marker_index + 2 * orbit_length);
    check(!watch_out_of_range && out_of_range_pulses == range_before,
          "near marker: never out of range");

    // a marker corrupted far out of range is never confirmed, so it is never found out of range
    @(negedge clk);
    check(modulo(expected_reference - tb_arrival[SearchLink] - FarMarker) > AlignSkewMax + tb_guard,
          "stimulus: far marker out of range");
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    marker_index = next_marker(link_phase[SearchLink], input_index + orbit_length);
    restart_until[SearchLink] = marker_index - 2 * NearMarker;
    flip_words[SearchLink][marker_index+FarMarker] = 1'b1;
    wait_crossings(4);
    check(stat.masked[SearchLink], "far marker: link masked by its restart");
    watch(SearchLink);
    wait_index(marker_index + 2 * orbit_length + 8);
    check_search_readmit("far marker", marker_index + 2 * orbit_length);
    check(!watch_out_of_range && out_of_range_pulses == range_before,
          "far marker: never out of range");

    // A lost first marker leaves the run without an arrival. The next marker comes an orbit
    // into the run and is confirmed at once.
    @(negedge clk);
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    marker_index = next_marker(link_phase[SearchLink], input_index + orbit_length);
    restart_until[SearchLink] = marker_index - 2 * NearMarker;
    flip_words[SearchLink][marker_index] = 1'b1;
    wait_crossings(4);
    check(stat.masked[SearchLink], "lost marker: link masked by its restart");
    watch(SearchLink);
    wait_index(marker_index + orbit_length + 8);
    check_search_readmit("lost marker", marker_index + orbit_length + 1);

    // Resyncs every quarter orbit leave a masked link searching. Link 15 is out of range, so
    // a Resync restarts its search, and it is found out of range again in crossing R + 2 +
    // orbit. The Resyncs in between find it masked and leave it so.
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
        found_word = resync_word + 2 + orbit_length;
        restarts++;
      end
      wait_crossings(orbit_length / ResyncsPerOrbit - 1);
    end
    wait_index(clean_from + 2 * orbit_length);
    check_search_readmit("resyncs", clean_from + orbit_length);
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

    // a return one crossing past the reference is found out of range once its run is confirmed
    @(negedge clk);
    range_before = out_of_range_pulses;
    late_shift = expected_auto[SearchLink] + 1;
    clean_from = input_index + 4 * NearMarker;
    restart_until[SearchLink] = clean_from;
    link_phase[SearchLink] = link_phase[SearchLink] - late_shift;
    wait_index(clean_from + orbit_length - 8);
    check(stat.link_state[SearchLink] == 2'd0, $sformatf(
          "late return: masked before its run is confirmed (state %0d)", stat.link_state[SearchLink]
          ));
    wait_index(clean_from + orbit_length + 8);
    check(stat.link_state[SearchLink] == 2'd2 && stat.out_of_range[SearchLink],
          "late return: out of range");
    check(out_of_range_pulses == range_before + 1, $sformatf(
          "late return: %0d out-of-range pulses, expected 1", out_of_range_pulses - range_before));

    // a Resync restarts the search of an out-of-range link, which is judged again an orbit later
    pulse_resync();
    found_word = tick_word() + 2 + orbit_length;
    wait_crossings(4);
    check(stat.link_state[SearchLink] == 2'd0 && !stat.out_of_range[SearchLink],
          "resync: out-of-range link searches again");
    wait_index(found_word - 8);
    check(stat.link_state[SearchLink] == 2'd0, $sformatf(
          "resync: its run and arrival dropped, not judged within the orbit (state %0d)",
          stat.link_state[SearchLink]
          ));
    wait_index(found_word + 8);
    check(stat.link_state[SearchLink] == 2'd2 && stat.link_state[MisplacedLink] == 2'd2, $sformatf(
          "resync: link %0d and link 15 out of range again", SearchLink));
    // both runs start in the same crossing, so both are found in one crossing
    check(out_of_range_pulses == range_before + 2, $sformatf(
          "resync: counted again (%0d pulses, expected 2)", out_of_range_pulses - range_before));

    // back at its old timing
    @(negedge clk);
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    clean_from = input_index + 4 * NearMarker;
    restart_until[SearchLink] = clean_from;
    link_phase[SearchLink] = link_phase[SearchLink] + late_shift;
    wait_crossings(4);
    watch(SearchLink);
    wait_index(clean_from + orbit_length + 8);
    check(watch_word == clean_from + orbit_length && watch_delay == search_delay, $sformatf(
          "old timing: readmitted at word %0d with delay %0d, expected %0d and %0d",
          watch_word,
          watch_delay,
          clean_from + orbit_length,
          search_delay
          ));
    watch_link = -1;
    check_alignment(NewOffset, "after the late return");

    // In a realign-all, a marker corrupted four crossings before the real one of the latest
    // link gives a run that the real marker ends, so the measurement waits an orbit for the
    // new run.
    latest = -1;
    for (int link = 0; link < NumLinks; link++) begin
      if (expected_span[link] && expected_auto[link] == tb_guard) latest = link;
    end
    check(latest >= 0, "stimulus: a latest link");
    if (latest < 0) latest = 0;
    while (modulo(input_index + link_phase[latest]) != orbit_length / 2) @(negedge clk);
    cfg.realign = 1'b1;
    @(negedge clk);
    cfg.realign = 1'b0;
    while (stat.state != 2'd1) @(negedge clk);
    marker_index = next_marker(link_phase[latest], input_index);
    check(marker_index - NearMarker > input_index, "stimulus: corrupted marker after E");
    flip_words[latest][marker_index-NearMarker] = 1'b1;
    while (!(stat.state == 2'd2 && stat.done) && input_index < marker_index + 2 * orbit_length) begin
      @(negedge clk);
    end
    done_word = tick_word();
    check(done_word == marker_index + orbit_length + 20, $sformatf(
          "corrupted marker at realign-all: done at word %0d, expected %0d",
          done_word,
          marker_index + orbit_length + 20
          ));
    wait_crossings(4);
    check(int'(stat.reference_arrival) == expected_reference, $sformatf(
          "corrupted marker at realign-all: reference %0d, expected %0d",
          stat.reference_arrival,
          expected_reference
          ));
    check_alignment(NewOffset, "realign-all with a corrupted marker");

    // A marker corrupted after the real one holds a link past the measurement limit of two
    // orbits. The realign-all goes on without it, and its search readmits it. A marker
    // corrupted in crossing M on the latest link gives no arrival, so the reference stays, and
    // the new run keeps that link from its admission.
    @(negedge clk);
    readmit_before = int'(stat.counter[SearchLink][AlignCntReadmit]);
    latest_readmit_before = int'(stat.counter[latest][AlignCntReadmit]);
    while (modulo(input_index + link_phase[SearchLink]) != orbit_length / 2) @(negedge clk);
    cfg.realign = 1'b1;
    @(negedge clk);
    cfg.realign = 1'b0;
    while (stat.state != 2'd1) @(negedge clk);
    measure_word = tick_word();
    marker_index = next_marker(link_phase[SearchLink], input_index);
    check(marker_index > measure_word + 2, "stimulus: real marker more than two crossings after E");
    flip_words[SearchLink][marker_index+NearMarker] = 1'b1;
    end_word = measure_word + 2 * orbit_length + 2;
    check(modulo(end_word + link_phase[latest]) != 0, "stimulus: crossing M not a marker crossing");
    flip_words[latest][end_word] = 1'b1;
    while (!(stat.state == 2'd2 && stat.done) && input_index < measure_word + 3 * orbit_length) begin
      @(negedge clk);
    end
    done_word = tick_word();
    check(done_word == end_word + 20, $sformatf(
          "measurement limit: done at word %0d, expected %0d", done_word, end_word + 20));
    wait_crossings(4);
    check(
        int'(stat.reference_arrival) == expected_reference, $sformatf(
        "measurement limit: reference %0d, expected %0d", stat.reference_arrival, expected_reference
        ));
    check(stat.link_state[SearchLink] == 2'd0, "measurement limit: link left searching");
    check(stat.link_state[latest] == 2'd0, "marker in crossing M: latest link left searching");
    watch(SearchLink);
    wait_index(marker_index + 2 * orbit_length + 8);
    check(watch_word == marker_index + 2 * orbit_length && watch_delay == search_delay, $sformatf(
          "measurement limit: readmitted at word %0d with delay %0d, expected %0d and %0d",
          watch_word,
          watch_delay,
          marker_index + 2 * orbit_length,
          search_delay
          ));
    check(int'(stat.counter[SearchLink][AlignCntReadmit]) == readmit_before + 1,
          "measurement limit: readmitted by its search");
    watch_link = -1;
    wait_index(end_word + orbit_length - 8);
    check(stat.link_state[latest] == 2'd0, "marker in crossing M: latest link masked for an orbit");
    wait_index(end_word + orbit_length + 8);
    check(
        stat.link_state[latest] == 2'd1 &&
            int'(stat.counter[latest][AlignCntReadmit]) == latest_readmit_before + 1,
        "marker in crossing M: latest link readmitted an orbit after it");
    check_alignment(NewOffset, "after the measurement limit");

    $display("rows: %0d delay-0 latency checks, %0d corrected-error pulses, %0d discontinuities",
             latency_checks, ecc_single_pulses, discontinuity_rows);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "aligner smoke test failed");
    end
    $finish;
  end

endmodule
