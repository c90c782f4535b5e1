module tb_output_share;
  import sey_pkg::*;

  localparam int Outputs = NumOutputs;
  localparam int PortLatency = 4;
  localparam int LevelLimit = OutFifoDepth - FragmentMax;
  localparam int FragmentMin = HeaderWords + 1 + TrailerWords;
  localparam int SideW = OutDataCheckW + FramingW;
  localparam int CounterMax = (1 << CounterW) - 1;
  localparam int ReportLimit = 40;
  localparam longint WatchdogBase = 3_000_000;
  localparam longint WatchdogPerFragment = 200;
  localparam int DrainCycles = 20_000;
  localparam int ResetCycles = 32;

  typedef enum int {
    ReadyHigh,
    ReadyLow,
    ReadyRandom,
    ReadyAlternate,
    ReadyBursts,
    ReadyStopAtLast,
    ReadyHeld
  } ready_mode_e;

  typedef enum int {
    EccClean,
    EccSingle,
    EccDouble
  } ecc_e;

  typedef struct {
    int      serial;
    int      length;
    return_e kind;
  } fragment_t;

  typedef struct {
    logic [StreamW-1:0]       data;
    bit                       last;
    return_e                  kind;
    int                       fragment;
    int                       index;
    longint                   taken;
    logic [StreamW-1:0]       data_flips;
    logic [OutDataCheckW-1:0] check_flips;
    logic [FramingW-1:0]      framing_flips;
  } word_t;

  logic clk;
  logic rst_n;
  logic [Outputs-1:0][StreamW-1:0] tdata;
  logic [Outputs-1:0] tvalid;
  logic [Outputs-1:0] tready;
  logic [Outputs-1:0] tlast;
  logic fragment_pulse;
  logic ecc_single;
  logic ecc_double;
  logic framing_single;
  logic framing_double;
  logic seu;

  sey_cfg_if cfg ();
  sey_frag_if frag ();
  sey_return_if ret ();
  sey_share_stat_if stat ();

  sey_output_share u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg             (cfg),
      .frag            (frag),
      .ret             (ret),
      .stat            (stat),
      .m_axis_tdata_o  (tdata),
      .m_axis_tvalid_o (tvalid),
      .m_axis_tready_i (tready),
      .m_axis_tlast_o  (tlast),
      .fragment_o      (fragment_pulse),
      .ecc_single_o    (ecc_single),
      .ecc_double_o    (ecc_double),
      .framing_single_o(framing_single),
      .framing_double_o(framing_double),
      .seu_o           (seu)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // results

  int passed;
  int failed;
  int mismatches;
  int case_mismatches;
  longint cycle;
  longint watchdog_cycles = WatchdogBase;
  bit trace;

  function automatic void error(string message);
    mismatches++;
    case_mismatches++;
    if (mismatches <= ReportLimit) $display("MISMATCH cycle %0d: %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
      $display("pass: %s", message);
    end else begin
      failed++;
      $display("FAIL: %s", message);
    end
  endfunction

  // reference code

  logic [OutDataCheckW-1:0] columns[StreamW];
  logic [FramingW-1:0] framing_codes[4];

  function automatic void build_tables();
    logic [7:0] column;
    for (int index = 0; index < StreamW; index++) begin
      column = hsiao_column(OutDataCheckW, index);
      columns[index] = column[OutDataCheckW-1:0];
    end
    framing_codes[0] = FramingNotLast;
    framing_codes[1] = FramingLastCredit;
    framing_codes[2] = FramingLastRun;
    framing_codes[3] = FramingLastNone;
  endfunction

  function automatic logic [OutDataCheckW-1:0] check_bits(logic [StreamW-1:0] data);
    logic [OutDataCheckW-1:0] parity = '0;
    for (int index = 0; index < StreamW; index++) begin
      if (data[index]) parity ^= columns[index];
    end
    return parity;
  endfunction

  function automatic logic [FramingW-1:0] framing_of(bit last, return_e kind);
    if (!last) return FramingNotLast;
    case (kind)
      ReturnCredit: return FramingLastCredit;
      ReturnRun: return FramingLastRun;
      default: return FramingLastNone;
    endcase
  endfunction

  function automatic void decode_data(word_t word, output logic [StreamW-1:0] data,
                                      output ecc_e ecc);
    logic [StreamW-1:0] read;
    logic [OutDataCheckW-1:0] syndrome;
    read = word.data ^ word.data_flips;
    syndrome = check_bits(read) ^ check_bits(word.data) ^ word.check_flips;
    data = read;
    ecc = EccClean;
    if (syndrome != '0) begin
      if ($countones(syndrome) % 2 == 1) begin
        ecc = EccSingle;
        for (int index = 0; index < StreamW; index++) begin
          if (columns[index] == syndrome) data[index] = ~data[index];
        end
      end else begin
        ecc = EccDouble;
      end
    end
  endfunction

  // 0 clean, 1 corrected, 2 uncorrectable
  function automatic void decode_framing(word_t word, output bit last, output return_e kind,
                                         output int status);
    logic [FramingW-1:0] field;
    int best;
    int distance;
    field = framing_of(word.last, word.kind) ^ word.framing_flips;
    best  = 0;
    for (int code = 1; code < 4; code++) begin
      if ($countones(field ^ framing_codes[code]) < $countones(field ^ framing_codes[best]))
        best = code;
    end
    distance = $countones(field ^ framing_codes[best]);
    if (distance > 2) begin
      last   = 1'b1;
      kind   = ReturnNone;
      status = 2;
    end else begin
      last   = best != 0;
      kind   = best == 1 ? ReturnCredit : best == 2 ? ReturnRun : ReturnNone;
      status = distance == 0 ? 0 : 1;
    end
  endfunction

  // builder drive state, shared with the stimulus
  fragment_t send_q[$];
  bit builder_active;
  fragment_t builder_current;
  int builder_index;
  int current_serial;
  int builder_gap_percent;
  int next_serial;
  int next_word;

  int first_word_of[int];
  longint reset_release_cycle = -1;

  function automatic logic [StreamW-1:0] word_data(int serial);
    return (StreamW'(serial) * 32'h9E37_79B1) ^ 32'h5A3C_0F96;
  endfunction

  // cycle model of the unit

  word_t held[Outputs][$];
  int credits[Outputs];
  bit run_held[Outputs];
  bit flush_pending[Outputs];
  int open_fragments[Outputs];
  int counter[OutputCounters];
  int last_chosen;
  int writing_to;
  bit expect_fragment;
  bit expect_ecc_single;
  bit expect_ecc_double;
  bit expect_framing_single;
  bit expect_framing_double;
  bit reset_seen;
  bit rst_prev;
  bit flushed_prev[Outputs];
  logic [Outputs-1:0] tvalid_prev;
  logic [Outputs-1:0] tready_prev;
  logic [Outputs-1:0][StreamW-1:0] tdata_prev;
  logic [Outputs-1:0] tlast_prev;
  bit builder_took;

  // independent scoreboard of fragments
  fragment_t sent[int];
  int delivered_words[int];
  int fragment_output[int];
  bit dropped[int];
  bit abandoned[int];
  int last_on_output[Outputs];
  longint word_owner[logic [StreamW-1:0]];

  // what each case should have hit
  int seen_take[Outputs];
  int seen_tie;
  int seen_fewer;
  int seen_wait_level;
  int seen_wait_credits;
  int seen_wait_run;
  int seen_wait_disabled;
  int seen_two_returns;
  int seen_flush_handshake;
  int seen_flush_quiet;
  int seen_flush_ignored;
  int seen_flush_waited;
  int seen_flush_cancelled;
  int seen_framing_corrected;
  int seen_framing_uncorrectable;
  int seen_data_single;
  int seen_data_double;
  int seen_reset_valid;
  int seen_first_cycle_take;
  int seen_clear_with_increment;
  int seen_enable_in_fragment;
  int seen_stall[Outputs];

  // cover point triggers, one cycle wide
  logic cover_take0;
  logic cover_take1;
  logic cover_tie;
  logic cover_fewer;
  logic cover_wait_level;
  logic cover_wait_credits;
  logic cover_wait_run;
  logic cover_wait_disabled;
  logic cover_two_returns;
  logic cover_flush_handshake;
  logic cover_flush_quiet;
  logic cover_flush_ignored;
  logic cover_flush_waited;
  logic cover_flush_cancelled;
  logic cover_framing_corrected;
  logic cover_framing_uncorrectable;
  logic cover_data_single;
  logic cover_data_double;
  logic cover_stall0;
  logic cover_stall1;
  logic cover_reset_valid;
  logic cover_first_cycle_take;

  function automatic void model_reset();
    foreach (held[output_index]) begin
      foreach (held[output_index][position]) begin
        if (!fragment_done(held[output_index][position].fragment))
          abandoned[held[output_index][position].fragment] = 1'b1;
      end
      held[output_index].delete();
      credits[output_index] = 0;
      run_held[output_index] = 1'b0;
      flush_pending[output_index] = 1'b0;
      open_fragments[output_index] = 0;
      flushed_prev[output_index] = 1'b0;
    end
    foreach (counter[index]) counter[index] = 0;
    last_chosen = 1;
    if (writing_to >= 0) abandoned[current_serial] = 1'b1;
    writing_to = -1;
    expect_fragment = 1'b0;
    expect_ecc_single = 1'b0;
    expect_ecc_double = 1'b0;
    expect_framing_single = 1'b0;
    expect_framing_double = 1'b0;
  endfunction

  function automatic bit fragment_done(int serial);
    return sent.exists(serial) && delivered_words[serial] == sent[serial].length;
  endfunction

  function automatic void check_reset_outputs();
    for (int n = 0; n < Outputs; n++) begin
      if (tvalid[n] !== 1'b0) error($sformatf("output %0d valid %b in reset", n, tvalid[n]));
      if (tdata[n] !== '0 || tlast[n] !== 1'b0)
        error($sformatf("output %0d data or last not 0 in reset", n));
    end
    if (frag.ready !== 1'b0 && frag.valid) error("builder word accepted in reset");
    if (ret.credits !== '0 || ret.runs !== '0) error("returns in reset");
    if ({fragment_pulse, ecc_single, ecc_double, framing_single, framing_double} !== '0)
      error("event pulse in reset");
    if (seu !== 1'b0) error("seu in reset");
    check_stat();
  endfunction

  // one cycle of the reference, at the edge that ends it
  function automatic void model_cycle();
    bit in_reset;
    bit entering_reset;
    bit eligible[Outputs];
    bit want_valid[Outputs];
    bit accepted[Outputs];
    bit flush_acts[Outputs];
    int credits_back;
    int runs_back;
    int increment[OutputCounters];
    bit returning[Outputs];
    bit next_fragment;
    bit next_ecc_single;
    bit next_ecc_double;
    bit next_framing_single;
    bit next_framing_double;
    int level[Outputs];

    // the state is reset in a cycle after an edge with the reset low, and the cycle after the
    // release is an ordinary one
    in_reset = !rst_n && !rst_prev;
    entering_reset = !rst_n && rst_prev;
    builder_took = 1'b0;
    cover_take0 = 0;
    cover_take1 = 0;
    cover_tie = 0;
    cover_fewer = 0;
    cover_wait_level = 0;
    cover_wait_credits = 0;
    cover_wait_run = 0;
    cover_wait_disabled = 0;
    cover_two_returns = 0;
    cover_flush_handshake = 0;
    cover_flush_quiet = 0;
    cover_flush_ignored = 0;
    cover_flush_waited = 0;
    cover_flush_cancelled = 0;
    cover_framing_corrected = 0;
    cover_framing_uncorrectable = 0;
    cover_data_single = 0;
    cover_data_double = 0;
    cover_stall0 = 0;
    cover_stall1 = 0;
    cover_reset_valid = 0;
    cover_first_cycle_take = 0;

    // outputs while the unit is in reset
    if (in_reset) begin
      if (reset_seen) check_reset_outputs();
      reset_seen = 1'b1;
      model_reset();
      rst_prev = rst_n;
      tvalid_prev = '0;
      tready_prev = tready;
      return;
    end
    if (!reset_seen) begin
      rst_prev = rst_n;
      return;
    end

    // registered events of the previous cycle
    if (fragment_pulse !== expect_fragment)
      error($sformatf("fragment pulse %b, want %b", fragment_pulse, expect_fragment));
    if (ecc_single !== expect_ecc_single)
      error($sformatf("ecc single pulse %b, want %b", ecc_single, expect_ecc_single));
    if (ecc_double !== expect_ecc_double)
      error($sformatf("ecc double pulse %b, want %b", ecc_double, expect_ecc_double));
    if (framing_single !== expect_framing_single)
      error($sformatf("framing single pulse %b, want %b", framing_single, expect_framing_single));
    if (framing_double !== expect_framing_double)
      error($sformatf("framing double pulse %b, want %b", framing_double, expect_framing_double));
    if (reset_seen && seu !== 1'b0) error("seu pulse without an upset");

    check_stat();

    // eligibility from the counts at the start of the cycle
    for (int n = 0; n < Outputs; n++) begin
      level[n] = held[n].size();
      eligible[n] = cfg.output_enable[n] && level[n] <= LevelLimit && credits[n] < OutCreditsMax &&
          !run_held[n];
    end

    // ports
    next_fragment = 0;
    next_ecc_single = 0;
    next_ecc_double = 0;
    next_framing_single = 0;
    next_framing_double = 0;
    credits_back = 0;
    runs_back = 0;
    returning = '{default: 1'b0};
    foreach (increment[index]) increment[index] = 0;
    for (int n = 0; n < Outputs; n++) begin
      want_valid[n] = held[n].size() > 0 && cycle - held[n][0].taken >= PortLatency;
      accepted[n]   = 1'b0;
      // a valid may fall in the cycle in which the reset is asserted
      if (tvalid[n] !== want_valid[n] && !(entering_reset && tvalid[n] === 1'b0)) begin
        error($sformatf(
              "output %0d valid %b, want %b (%0d words held%s)",
              n,
              tvalid[n],
              want_valid[n],
              held[n].size(),
              held[n].size() > 0 ? $sformatf(
                  ", head taken in cycle %0d", held[n][0].taken
              ) : ""
              ));
      end
      if (tvalid[n] !== 1'b1 && (tdata[n] !== '0 || tlast[n] !== 1'b0))
        error($sformatf("output %0d data %h last %b while valid low", n, tdata[n], tlast[n]));

      // stream rules, independent of the model
      if (tvalid_prev[n] && !tready_prev[n] && !flushed_prev[n] && !entering_reset) begin
        if (tvalid[n] !== 1'b1) error($sformatf("output %0d valid dropped without a handshake", n));
        else if (tdata[n] !== tdata_prev[n] || tlast[n] !== tlast_prev[n])
          error($sformatf("output %0d data or last changed while stalled", n));
      end
      if (tvalid[n] === 1'b1 && !tready[n]) begin
        seen_stall[n]++;
        if (n == 0) cover_stall0 = 1;
        else cover_stall1 = 1;
      end

      if (tvalid[n] === 1'b1 && tready[n]) begin
        accepted[n] = 1'b1;
        if (held[n].size() == 0) begin
          error($sformatf("output %0d sent a word while holding none", n));
        end else begin
          word_t word;
          logic [StreamW-1:0] data;
          ecc_e ecc;
          bit last;
          return_e kind;
          int framing_status;
          word = held[n].pop_front();
          decode_data(word, data, ecc);
          decode_framing(word, last, kind, framing_status);
          if (tdata[n] !== data || tlast[n] !== last) begin
            error($sformatf(
                  "output %0d fragment %0d word %0d: data %h last %b, want %h last %b",
                  n,
                  word.fragment,
                  word.index,
                  tdata[n],
                  tlast[n],
                  data,
                  last
                  ));
          end
          score_word(n, word, ecc == EccDouble);
          if (ecc == EccSingle) begin
            next_ecc_single = 1;
            seen_data_single++;
            cover_data_single = 1;
          end
          if (ecc == EccDouble) begin
            next_ecc_double = 1;
            seen_data_double++;
            cover_data_double = 1;
          end
          if (framing_status == 1) begin
            next_framing_single = 1;
            seen_framing_corrected++;
            cover_framing_corrected = 1;
          end
          if (framing_status == 2) begin
            next_framing_double = 1;
            seen_framing_uncorrectable++;
            cover_framing_uncorrectable = 1;
          end
          if (last) begin
            next_fragment = 1;
            increment[n]  = 1;
            if (open_fragments[n] > 0) open_fragments[n]--;
            if (kind == ReturnCredit) begin
              credits_back++;
              credits[n]--;
              returning[n] = 1'b1;
            end
            if (kind == ReturnRun) begin
              runs_back++;
              run_held[n]  = 1'b0;
              returning[n] = 1'b1;
            end
          end
        end
      end
    end

    // flushes
    for (int n = 0; n < Outputs; n++) begin
      flush_acts[n] = 1'b0;
      if (cfg.output_enable[n]) begin
        if (cfg.output_flush[n]) begin
          seen_flush_ignored++;
          cover_flush_ignored = 1;
        end
        if (flush_pending[n]) begin
          seen_flush_cancelled++;
          cover_flush_cancelled = 1;
        end
        flush_pending[n] = 1'b0;
      end else begin
        if (flush_pending[n] && writing_to == n) begin
          seen_flush_waited++;
          cover_flush_waited = 1;
        end
        if (flush_pending[n] && writing_to != n) begin
          flush_acts[n] = 1'b1;
          flush_pending[n] = 1'b0;
          if (accepted[n]) begin
            seen_flush_handshake++;
            cover_flush_handshake = 1;
          end else begin
            seen_flush_quiet++;
            cover_flush_quiet = 1;
          end
          credits_back += credits[n];
          runs_back += int'(run_held[n]);
          if (credits[n] > 0 || run_held[n]) returning[n] = 1'b1;
          increment[2+n] = open_fragments[n];
          foreach (held[n][position]) dropped[held[n][position].fragment] = 1'b1;
          held[n].delete();
          credits[n] = 0;
          run_held[n] = 1'b0;
          open_fragments[n] = 0;
        end

        // a flush command is pending from the cycle after it
        if (cfg.output_flush[n]) flush_pending[n] = 1'b1;
      end
    end

    // returns, combinational in the cycle
    if (returning[0] && returning[1]) begin
      seen_two_returns++;
      cover_two_returns = 1;
    end
    if (!entering_reset) begin
      if (ret.credits !== ReturnCreditsW'(credits_back) || ret.runs !== ReturnRunsW'(runs_back)) begin
        error($sformatf(
              "returns %0d credits %0d runs, want %0d and %0d",
              ret.credits,
              ret.runs,
              credits_back,
              runs_back
              ));
      end
    end

    // builder
    if (frag.valid) begin
      if (writing_to >= 0) begin
        if (frag.ready === 1'b1) take_word(writing_to);
        else if (!entering_reset) error("builder waits inside a fragment");
      end else begin
        bit any_eligible;
        int choice;
        any_eligible = eligible[0] || eligible[1];
        if (!entering_reset && frag.ready !== any_eligible) begin
          error($sformatf(
                "first word ready %b, want %b (enable %b, levels %0d %0d, credits %0d %0d, runs %b %b)",
                frag.ready,
                any_eligible,
                cfg.output_enable,
                level[0],
                level[1],
                credits[0],
                credits[1],
                run_held[0],
                run_held[1]
                ));
        end
        if (!any_eligible) begin
          for (int n = 0; n < Outputs; n++) begin
            if (!cfg.output_enable[n]) begin
              seen_wait_disabled++;
              cover_wait_disabled = 1;
            end else if (level[n] > LevelLimit) begin
              seen_wait_level++;
              cover_wait_level = 1;
            end else if (credits[n] >= OutCreditsMax) begin
              seen_wait_credits++;
              cover_wait_credits = 1;
            end else if (run_held[n]) begin
              seen_wait_run++;
              cover_wait_run = 1;
            end
          end
        end
        if (frag.ready === 1'b1) begin
          if (eligible[0] && eligible[1]) begin
            if (level[0] == level[1]) begin
              choice = 1 - last_chosen;
              seen_tie++;
              cover_tie = 1;
            end else begin
              choice = level[1] < level[0] ? 1 : 0;
              seen_fewer++;
              cover_fewer = 1;
            end
          end else begin
            choice = eligible[1] ? 1 : 0;
          end
          if (!any_eligible) choice = last_chosen;
          if (trace) begin
            $display(
                "trace %0d: fragment %0d to output %0d, eligible %b %b, levels %0d %0d, last %0d",
                cycle, current_serial, choice, eligible[0], eligible[1], level[0], level[1],
                last_chosen);
          end
          last_chosen = choice;
          seen_take[choice]++;
          if (choice == 0) cover_take0 = 1;
          else cover_take1 = 1;
          if (cycle == reset_release_cycle) begin
            seen_first_cycle_take++;
            cover_first_cycle_take = 1;
          end
          open_fragments[choice]++;
          if (frag.kind == ReturnCredit) credits[choice]++;
          if (frag.kind == ReturnRun) run_held[choice] = 1'b1;
          writing_to = choice;
          take_word(choice);
        end
      end
    end

    // counters
    for (int index = 0; index < OutputCounters; index++) begin
      if (stat.counter_clear[index]) begin
        if (increment[index] != 0) seen_clear_with_increment++;
        counter[index] = 0;
      end else begin
        counter[index] = counter[index] + increment[index] > CounterMax ? CounterMax :
            counter[index] + increment[index];
      end
    end

    if (entering_reset) begin
      for (int n = 0; n < Outputs; n++) begin
        if (want_valid[n]) begin
          seen_reset_valid++;
          cover_reset_valid = 1;
        end
      end
    end

    expect_fragment = next_fragment;
    expect_ecc_single = next_ecc_single;
    expect_ecc_double = next_ecc_double;
    expect_framing_single = next_framing_single;
    expect_framing_double = next_framing_double;
    for (int n = 0; n < Outputs; n++) flushed_prev[n] = flush_acts[n];
    tvalid_prev = tvalid;
    tready_prev = tready;
    tdata_prev = tdata;
    tlast_prev = tlast;
    rst_prev = rst_n;
    if (!rst_n) begin
      reset_seen = 1'b1;
      model_reset();
    end
  endfunction

  function automatic void take_word(int output_index);
    word_t word;
    word.data = frag.data;
    word.last = frag.last;
    word.kind = return_e'(frag.kind);
    word.fragment = current_serial;
    word.index = builder_index;
    word.taken = cycle;
    word.data_flips = '0;
    word.check_flips = '0;
    word.framing_flips = '0;
    if (frag.data !== word_data(next_word_serial_of(current_serial, builder_index)))
      error("testbench: builder word out of step");
    held[output_index].push_back(word);
    if (fragment_output.exists(current_serial) && fragment_output[current_serial] != output_index)
      error($sformatf("fragment %0d assigned twice", current_serial));
    fragment_output[current_serial] = output_index;
    builder_took = 1'b1;
    if (frag.last) writing_to = -1;
  endfunction

  function automatic int next_word_serial_of(int serial, int index);
    return first_word_of[serial] + index;
  endfunction

  // what the port carries, checked without the assignment model
  function automatic void score_word(int output_index, word_t word, bit double_error);
    longint owner;
    int serial;
    int index;
    if (double_error) begin
      serial = word.fragment;
      index  = word.index;
    end else if (!word_owner.exists(tdata[output_index])) begin
      error($sformatf("output %0d word %h belongs to no fragment", output_index, tdata[output_index]
            ));
      return;
    end else begin
      owner  = word_owner[tdata[output_index]];
      serial = int'(owner >> 16);
      index  = int'(owner & 16'hFFFF);
      if (serial != word.fragment || index != word.index) return;
    end
    if (delivered_words[serial] != index)
      error($sformatf(
            "fragment %0d word %0d sent after %0d words", serial, index, delivered_words[serial]));
    if (index == 0 && serial <= last_on_output[output_index])
      error($sformatf(
            "output %0d fragment %0d after fragment %0d",
            output_index,
            serial,
            last_on_output[output_index]
            ));
    if (index == 0) last_on_output[output_index] = serial;
    delivered_words[serial] = index + 1;
    word_owner.delete(word_data(first_word_of[serial] + index));
  endfunction

  function automatic void check_stat();
    for (int n = 0; n < Outputs; n++) begin
      if (stat.level[n] !== OutLevelW'(held[n].size()))
        error($sformatf("output %0d level %0d, want %0d", n, stat.level[n], held[n].size()));
      if (stat.credits[n] !== OutCreditsW'(credits[n]))
        error($sformatf("output %0d credits %0d, want %0d", n, stat.credits[n], credits[n]));
      if (stat.run_held[n] !== run_held[n])
        error($sformatf("output %0d run held %b, want %b", n, stat.run_held[n], run_held[n]));
      if (stat.receiving[n] !== (writing_to == n))
        error($sformatf("output %0d receiving %b, want %b", n, stat.receiving[n], writing_to == n));
      if (stat.flush_pending[n] !== flush_pending[n])
        error($sformatf(
              "output %0d flush pending %b, want %b", n, stat.flush_pending[n], flush_pending[n]));
    end
    for (int index = 0; index < OutputCounters; index++) begin
      if (stat.counter[index] !== CounterW'(counter[index]))
        error($sformatf(
              "counter %0d is %0d, want %0d",
              CounterBaseOutput + index,
              stat.counter[index],
              counter[index]
              ));
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    model_cycle();
    if (cycle > watchdog_cycles) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // cover points

  c_take_output0 :
  cover property (@(posedge clk) cover_take0);
  c_take_output1 :
  cover property (@(posedge clk) cover_take1);
  c_tie :
  cover property (@(posedge clk) cover_tie);
  c_fewer_words :
  cover property (@(posedge clk) cover_fewer);
  c_wait_level :
  cover property (@(posedge clk) cover_wait_level);
  c_wait_credits :
  cover property (@(posedge clk) cover_wait_credits);
  c_wait_run :
  cover property (@(posedge clk) cover_wait_run);
  c_wait_disabled :
  cover property (@(posedge clk) cover_wait_disabled);
  c_two_returns :
  cover property (@(posedge clk) cover_two_returns);
  c_flush_handshake :
  cover property (@(posedge clk) cover_flush_handshake);
  c_flush_quiet :
  cover property (@(posedge clk) cover_flush_quiet);
  c_flush_ignored :
  cover property (@(posedge clk) cover_flush_ignored);
  c_flush_waited :
  cover property (@(posedge clk) cover_flush_waited);
  c_flush_cancelled :
  cover property (@(posedge clk) cover_flush_cancelled);
  c_framing_corrected :
  cover property (@(posedge clk) cover_framing_corrected);
  c_framing_uncorrectable :
  cover property (@(posedge clk) cover_framing_uncorrectable);
  c_data_single :
  cover property (@(posedge clk) cover_data_single);
  c_data_double :
  cover property (@(posedge clk) cover_data_double);
  c_stall_output0 :
  cover property (@(posedge clk) cover_stall0);
  c_stall_output1 :
  cover property (@(posedge clk) cover_stall1);
  c_reset_with_valid :
  cover property (@(posedge clk) cover_reset_valid);
  c_take_after_reset :
  cover property (@(posedge clk) cover_first_cycle_take);

  // stimulus

  ready_mode_e ready_mode[Outputs];
  int ready_percent[Outputs];
  bit ready_burst[Outputs];
  bit reset_noise;

  function automatic bit chance(int percent);
    return int'($urandom_range(99, 0)) < percent;
  endfunction

  function automatic void drive_ready();
    for (int n = 0; n < Outputs; n++) begin
      case (ready_mode[n])
        ReadyHigh: tready[n] = 1'b1;
        ReadyLow: tready[n] = 1'b0;
        ReadyRandom: tready[n] = chance(ready_percent[n]);
        ReadyAlternate: tready[n] = ~tready[n];
        ReadyBursts: begin
          if (chance(ready_burst[n] ? 100 - ready_percent[n] : ready_percent[n]) && chance(10))
            ready_burst[n] = ~ready_burst[n];
          tready[n] = ready_burst[n];
        end
        ReadyHeld: ;
        default: begin
          tready[n] = !(held[n].size() > 0 && held[n][0].last && cycle + 1 - held[n][0].taken >=
                        PortLatency);
        end
      endcase
    end
  endfunction

  function automatic void drive_builder();
    bit started = 1'b0;
    if (builder_took) begin
      builder_index++;
      if (builder_index == builder_current.length) builder_active = 1'b0;
    end
    if (!rst_n) begin
      if (builder_active) abandoned[current_serial] = 1'b1;
      builder_active = 1'b0;
      frag.valid = reset_noise && chance(50);
      frag.data = $urandom();
      frag.last = 1'b0;
      frag.kind = ReturnCredit;
      return;
    end

    // an offered word stays until it is taken
    if (frag.valid && !builder_took && builder_active) return;

    frag.valid = 1'b0;
    frag.last  = 1'b0;
    frag.data  = '0;
    if (!builder_active && send_q.size() > 0 && !chance(builder_gap_percent)) begin
      builder_current = send_q.pop_front();
      builder_active = 1'b1;
      builder_index = 0;
      current_serial = builder_current.serial;
      first_word_of[current_serial] = next_word;
      sent[current_serial] = builder_current;
      delivered_words[current_serial] = 0;
      for (int index = 0; index < builder_current.length; index++) begin
        word_owner[word_data(next_word+index)] = (longint'(current_serial) << 16) | longint'(index);
      end
      next_word += builder_current.length;
      started = 1'b1;
    end
    if (builder_active && (started || !chance(builder_gap_percent))) begin
      frag.valid = 1'b1;
      frag.data  = word_data(first_word_of[current_serial] + builder_index);
      frag.last  = builder_index == builder_current.length - 1;
      frag.kind  = builder_current.kind;
    end
  endfunction

  task automatic step();
    @(negedge clk);
    cfg.output_flush   = '0;
    stat.counter_clear = '0;
    drive_ready();
    drive_builder();
  endtask

  task automatic wait_cycles(int count);
    repeat (count) step();
  endtask

  function automatic void send(return_e kind, int length);
    fragment_t fragment;
    fragment.serial = next_serial++;
    fragment.length = length;
    fragment.kind   = kind;
    send_q.push_back(fragment);
  endfunction

  function automatic int random_length();
    int draw = $urandom_range(99, 0);
    if (draw < 40) return $urandom_range(20, FragmentMin);
    if (draw < 80) return $urandom_range(70, 21);
    return $urandom_range(FragmentMax, 71);
  endfunction

  // a run of count events: every fragment but the last returns nothing
  function automatic void send_run(int count);
    for (int index = 0; index < count; index++) begin
      send(index == count - 1 ? ReturnRun : ReturnNone, $urandom_range(FragmentMin + 4, FragmentMin
           ));
    end
  endfunction

  function automatic bit idle();
    return send_q.size() == 0 && !builder_active && writing_to < 0 && held[0].size() == 0 &&
        held[1].size() == 0;
  endfunction

  task automatic drain(string what);
    int waited = 0;
    ready_mode[0] = ReadyHigh;
    ready_mode[1] = ReadyHigh;
    while (!idle() && waited < DrainCycles) begin
      step();
      waited++;
    end
    if (!idle()) error($sformatf("%s: not drained after %0d cycles", what, waited));
    wait_cycles(3);
  endtask

  task automatic wait_sent();
    int waited = 0;
    int limit = DrainCycles;
    foreach (send_q[index]) limit += 4 * send_q[index].length;
    while ((send_q.size() > 0 || builder_active) && waited < limit) begin
      step();
      waited++;
    end
    wait_cycles(PortLatency + 4);
  endtask

  task automatic wait_stopped_at_last(int output_index);
    int waited = 0;
    while (!(held[output_index].size() > 0 && held[output_index][0].last &&
             cycle + 1 - held[output_index][0].taken >= PortLatency) && waited < DrainCycles) begin
      step();
      waited++;
    end
  endtask

  // the reset falls and rises at a falling clock edge, and the builder offers its next word in
  // the first cycle after the release
  task automatic core_reset(int cycles);
    step();
    rst_n = 1'b0;
    cfg.output_enable = 2'b01;
    wait_cycles(cycles - 1);
    @(negedge clk);
    rst_n = 1'b1;
    reset_release_cycle = cycle + 1;
    cfg.output_flush = '0;
    stat.counter_clear = '0;
    drive_ready();
    drive_builder();
  endtask

  // every fragment sent so far is delivered once, dropped by a flush or cut by a reset
  function automatic void account(string what);
    int lost = 0;
    foreach (sent[serial]) begin
      if (!fragment_done(serial) && !dropped[serial] && !abandoned[serial]) lost++;
      if (fragment_done(serial) && dropped[serial]) lost++;
    end
    if (lost != 0)
      error($sformatf("%s: %0d fragments neither delivered once nor dropped", what, lost));
  endfunction

  task automatic begin_case();
    case_mismatches = 0;
  endtask

  task automatic end_case(string what, bit covered);
    account(what);
    check(case_mismatches == 0 && covered, $sformatf(
          "%s%s", what, covered ? "" : " (case not reached)"));
  endtask

  // memory upsets

  int data_macros[$];
  int side_macros[$];
  int side_of[int];
  int macro_output[int];

  function automatic int common_prefix(string left, string right);
    int length = 0;
    while (length < left.len() && length < right.len() && left[length] == right[length]) length++;
    return length;
  endfunction

  function automatic bit find_macros();
    for (int id = 0; id < sey_sram_model_pkg::paths.size(); id++) begin
      if (sey_sram_model_pkg::words[id] != OutFifoDepth) continue;
      if (sey_sram_model_pkg::bits[id] == StreamW) data_macros.push_back(id);
      if (sey_sram_model_pkg::bits[id] == SideW) side_macros.push_back(id);
    end
    foreach (data_macros[index]) begin
      int best = -1;
      int best_length = -1;
      foreach (side_macros[other]) begin
        int length = common_prefix(
            sey_sram_model_pkg::paths[data_macros[index]],
            sey_sram_model_pkg::paths[side_macros[other]]
        );
        if (length > best_length) begin
          best = side_macros[other];
          best_length = length;
        end
      end
      side_of[data_macros[index]] = best;
    end
    return data_macros.size() == Outputs && side_macros.size() == Outputs;
  endfunction

  // the macro pair and address of a held word, found by its unique data
  task automatic locate(int output_index, int position, output int data_id, output int side_id,
                        output int address);
    logic [63:0] contents[];
    logic [63:0] side[];
    word_t word;
    int found = 0;
    word = held[output_index][position];
    data_id = -1;
    side_id = -1;
    address = -1;
    foreach (data_macros[index]) begin
      sey_sram_model_pkg::dump(data_macros[index], contents);
      sey_sram_model_pkg::dump(side_of[data_macros[index]], side);
      for (int entry = 0; entry < OutFifoDepth; entry++) begin
        if (contents[entry][StreamW-1:0] == (word.data ^ word.data_flips) &&
            side[entry][SideW-1:0] == {framing_of(
                word.last, word.kind
            ) ^ word.framing_flips, check_bits(
                word.data
            ) ^ word.check_flips}) begin
          found++;
          data_id = data_macros[index];
          side_id = side_of[data_id];
          address = entry;
        end
      end
    end
    if (found != 1) begin
      error($sformatf(
            "output %0d fragment %0d word %0d found %0d times in the FIFO macros",
            output_index,
            word.fragment,
            word.index,
            found
            ));
      data_id = -1;
      return;
    end
    if (macro_output.exists(data_id) && macro_output[data_id] != output_index)
      error($sformatf(
            "a word of output %0d found in the macro of output %0d",
            output_index,
            macro_output[data_id]
            ));
    macro_output[data_id] = output_index;
  endtask

  // flips in data bits, check bits and framing bits of one held word
  task automatic upset(int output_index, int position, logic [StreamW-1:0] data_flips,
                       logic [OutDataCheckW-1:0] check_flips, logic [FramingW-1:0] framing_flips);
    int data_id;
    int side_id;
    int address;
    if (position < 0) begin
      error($sformatf("testbench: no such held word on output %0d", output_index));
      return;
    end
    locate(output_index, position, data_id, side_id, address);
    if (data_id < 0) return;
    for (int index = 0; index < StreamW; index++) begin
      if (data_flips[index]) sey_sram_model_pkg::flip(data_id, address, index);
    end
    for (int index = 0; index < OutDataCheckW; index++) begin
      if (check_flips[index]) sey_sram_model_pkg::flip(side_id, address, index);
    end
    for (int index = 0; index < FramingW; index++) begin
      if (framing_flips[index]) sey_sram_model_pkg::flip(side_id, address, OutDataCheckW + index);
    end
    held[output_index][position].data_flips ^= data_flips;
    held[output_index][position].check_flips ^= check_flips;
    held[output_index][position].framing_flips ^= framing_flips;
  endtask

  function automatic logic [31:0] random_bits(int width, int count);
    logic [31:0] bits = '0;
    while ($countones(bits) < count) bits[$urandom_range(width-1, 0)] = 1'b1;
    return bits;
  endfunction

  // position in the held words of word index of the fragment serial
  function automatic int position_of(int output_index, int serial, int index);
    foreach (held[output_index][position]) begin
      if (held[output_index][position].fragment == serial && held[output_index][position].index == index)
        return position;
    end
    return -1;
  endfunction

  `include "tb_output_share_cases.svh"

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    build_tables();
    cfg.link_enable = '0;
    cfg.pattern_enable = '0;
    cfg.depth = '0;
    cfg.window = '0;
    cfg.orbit = '0;
    cfg.global_offset = '0;
    cfg.err_consecutive = '0;
    cfg.err_in_span = '0;
    cfg.order_slip = '0;
    cfg.trunc_limit = '0;
    cfg.throttle_high = '0;
    cfg.throttle_low = '0;
    cfg.pattern_last = '0;
    cfg.pattern_loop = 1'b0;
    cfg.pattern_on_test_pulse = 1'b0;
    cfg.align_timeout = '0;
    cfg.guard = '0;
    cfg.prbs_enable = '0;
    cfg.coord_enable = '0;
    cfg.output_enable = 2'b01;
    cfg.spy_link = '0;
    cfg.spy_source = spy_source_e'(0);
    cfg.spy_pretrigger = '0;
    cfg.realign = 1'b0;
    cfg.pattern_start = 1'b0;
    cfg.pattern_stop = 1'b0;
    cfg.clear_counters = 1'b0;
    cfg.spy_arm = 1'b0;
    cfg.spy_trigger = 1'b0;
    cfg.output_flush = '0;
    stat.counter_clear = '0;
    frag.valid = 1'b0;
    frag.data = '0;
    frag.last = 1'b0;
    frag.kind = ReturnCredit;
    tready = '0;
    rst_n = 1'b0;
    rst_prev = 1'b0;
    writing_to = -1;
    last_on_output[0] = -1;
    last_on_output[1] = -1;
    builder_gap_percent = 0;
    ready_mode[0] = ReadyLow;
    ready_mode[1] = ReadyLow;
    $display("output share test, seed %0d", seed);
    run_cases();
  end

endmodule
