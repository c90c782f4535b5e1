module sey_aligner_lane
  import sey_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   write_i,
    input  logic                                                   tick_i,
    input  rx_stub_t                                               word_i,
    input  logic                                                   inject_i,
    input  aligned_word_t                                          inject_word_i,
    input  logic                                                   enable_i,
    input  logic                                                   participating_i,
    input  logic                                                   span_i,
    input  logic          [                 BxW-1:0]               orbit_i,
    input  logic          [                 BxW-1:0]               orbit_last_i,
    input  logic          [                 BxW-1:0]               arrival_count_i,
    input  logic          [                 BxW-1:0]               aligned_count_i,
    input  logic          [                 BxW-1:0]               reference_i,
    input  logic          [       GlobalOffsetW-1:0]               offset_i,
    input  logic          [         AlignGuardW-1:0]               guard_i,
    input  logic          [          DelayAddrW-1:0]               pointer_i,
    input  logic                                                   running_i,
    input  logic                                                   realign_i,
    input  logic                                                   measure_i,
    input  logic                                                   freeze_i,
    input  logic                                                   apply_i,
    input  logic                                                   admit_i,
    input  logic                                                   resync_i,
    input  logic          [                     7:0]               err_consecutive_i,
    input  logic          [                     7:0]               err_in_span_i,
    input  logic          [AlignCountersPerLink-1:0]               counter_clear_i,
    output aligned_word_t                                          word_o,
    output logic          [       StubPositionW-1:0]               position_o,
    output logic          [                     1:0]               state_o,
    output logic          [              DelayW-1:0]               delay_o,
    output logic          [                 BxW-1:0]               arrival_o,
    output logic                                                   known_o,
    output logic                                                   confirmed_o,
    output logic                                                   search_errored_o,
    output logic                                                   errored_o,
    output logic                                                   ecc_single_o,
    output logic                                                   ecc_double_o,
    output logic                                                   sync_loss_o,
    output logic                                                   sync_cause_o,
    output logic                                                   range_found_o,
    output logic          [AlignCountersPerLink-1:0][CounterW-1:0] counter_o,
    output logic                                                   seu_o
);

  localparam int ConsecutiveW = 8;
  localparam int BlockW = $clog2(AlignSpan);
  localparam int BlockCountW = BlockW + 1;
  localparam int MarkerCountW = 2;
  localparam int RamDelayMin = 2;
  localparam aligned_word_t StoredReset = '{status: StatusErrored, stub: '0};

  typedef enum logic [1:0] {
    LinkMasked     = 2'd0,
    LinkAligned    = 2'd1,
    LinkOutOfRange = 2'd2,
    LinkDisabled   = 2'd3
  } link_state_e;

  typedef struct packed {
    link_state_e             state;
    logic [DelayW-1:0]       delay;
    logic [BxW-1:0]          arrival;
    logic                    known;
    logic                    confirmed;
    logic [1:0]              expected;
    logic [ConsecutiveW-1:0] search_consecutive;
    logic [BlockCountW-1:0]  search_in_block;
    logic [BxW-1:0]          other;
    logic [MarkerCountW-1:0] others;
    logic [ConsecutiveW-1:0] consecutive;
    logic [BlockCountW-1:0]  in_block;
    logic                    missing_zero;
    logic [MarkerCountW-1:0] markers;
    logic [DelayW-1:0]       selected;
  } lane_t;

  localparam int LaneW = $bits(lane_t);

  // a new run: no expectation, no arrival, no errored words
  function automatic lane_t run_cleared(lane_t lane);
    lane_t cleared;
    cleared                    = lane;
    cleared.known              = 1'b0;
    cleared.confirmed          = 1'b0;
    cleared.search_consecutive = '0;
    cleared.search_in_block    = '0;
    cleared.others             = '0;
    return cleared;
  endfunction

  lane_t                     current;
  lane_t                     next;
  logic          [LaneW-1:0] current_bits;
  logic                      state_mismatch;

  // input word
  logic                      clean_in;
  aligned_word_t             in_word;
  aligned_word_t             held_q;

  assign clean_in = word_i.present & ~word_i.rx_error & ~word_i.order_error &
      ~word_i.parity_error & ~word_i.restart & ~word_i.slip;

  always_comb begin
    in_word.stub = word_i.stub;
    if (!clean_in) begin
      in_word.status = StatusErrored;
    end else if (stub_valid(word_i.stub)) begin
      in_word.status = StatusValid;
    end else begin
      in_word.status = StatusEmpty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q <= '{status: StatusErrored, stub: '0};
    end else if (tick_i) begin
      held_q <= in_word;
    end
  end

  // delay line: written in the xing cycle, read in the tick cycle that follows it
  logic          [    DelayW-1:0] total_delay;
  logic          [DelayAddrW-1:0] write_addr;
  logic          [DelayAddrW-1:0] read_addr;
  logic                           read_req;
  logic          [  EccWordW-1:0] write_code;
  logic          [  EccWordW-1:0] read_code;
  logic          [  AlignedW-1:0] decoded;
  logic                           read_single;
  logic                           read_double;
  aligned_word_t                  stored_q;
  logic                           stored_single_q;
  logic                           stored_double_q;

  assign total_delay = current.delay + DelayW'(offset_i);
  assign write_addr  = pointer_i - DelayAddrW'(1);
  assign read_addr   = pointer_i + DelayAddrW'(1) - DelayAddrW'(total_delay);
  assign read_req    = tick_i & (total_delay >= DelayW'(RamDelayMin));

  sey_secded_enc #(
      .DataW (AlignedW),
      .CheckW(EccCheckW)
  ) u_encode (
      .data_i(held_q),
      .code_o(write_code)
  );

  sey_ram_1p #(
      .Depth(DelayDepth),
      .Width(EccWordW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (write_i | read_req),
      .we_i   (write_i),
      .addr_i (write_i ? write_addr : read_addr),
      .wdata_i(write_code),
      .wmask_i('1),
      .rdata_o(read_code)
  );

  // The code word read in the tick comes out of the macro in the write cycle, and
  // is decoded and registered there. The tick that uses it then starts from the
  // corrected word, which keeps the decode off the event port paths.
  sey_secded_dec #(
      .DataW (AlignedW),
      .CheckW(EccCheckW)
  ) u_decode (
      .code_i  (read_code),
      .data_o  (decoded),
      .single_o(read_single),
      .double_o(read_double)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stored_q        <= StoredReset;
      stored_single_q <= 1'b0;
      stored_double_q <= 1'b0;
    end else if (write_i) begin
      stored_q        <= aligned_word_t'(decoded);
      stored_single_q <= read_single;
      stored_double_q <= read_double;
    end
  end

  // delay-line output
  aligned_word_t delayed;
  logic          from_ram;

  always_comb begin
    from_ram = 1'b0;
    if (current.selected == DelayW'(0)) begin
      delayed = in_word;
    end else if (current.selected == DelayW'(1)) begin
      delayed = held_q;
    end else begin
      delayed  = stored_q;
      from_ram = 1'b1;
    end
  end

  // word checks
  logic at_zero;
  logic at_end;
  logic marker;
  logic marker_wrong;
  logic marker_misplaced;
  logic crossing_wrong;
  logic status_wrong;
  logic ecc_wrong;
  logic errored;

  assign at_zero          = aligned_count_i == '0;
  assign at_end           = aligned_count_i == orbit_last_i;
  assign marker           = stub_bc0(delayed.stub);
  assign marker_wrong     = marker != at_zero;
  assign marker_misplaced = marker & ~at_zero;
  assign crossing_wrong   = stub_bx_lsb(delayed.stub) != aligned_count_i[1:0];
  assign status_wrong     = (delayed.status == StatusErrored) | (delayed.status == StatusMasked);
  assign ecc_wrong        = from_ram & stored_double_q;
  assign errored          = status_wrong | ecc_wrong | crossing_wrong | marker_wrong;

  // automatic delay against the reference
  logic [     BxW:0] auto_difference;
  logic [     BxW:0] auto_wrapped;
  logic [DelayW-1:0] auto_delay;
  logic [     BxW:0] auto_limit;
  logic              auto_in_range;

  // The wrapped difference is formed beside the plain one and each is compared
  // with the limit, so the range test behind the out-of-range pulse waits for
  // one subtraction only.
  assign auto_difference = {1'b0, reference_i} - {1'b0, current.arrival};
  assign auto_wrapped = {1'b0, reference_i} + {1'b0, orbit_i} - {1'b0, current.arrival};
  assign auto_delay = auto_difference[BxW] ? auto_wrapped[DelayW-1:0] : auto_difference[DelayW-1:0];
  assign auto_limit = (BxW + 1)'(AlignSkewMax) + (BxW + 1)'(guard_i);
  assign auto_in_range = auto_difference[BxW] ? auto_wrapped <= auto_limit :
      auto_difference <= auto_limit;

  // The range and delay tests are registered every cycle and read only in the
  // tick. Their inputs change only at a tick, and ticks are never in adjacent
  // cycles, so the copy read in a tick is never stale. The copy is voted, because
  // an upset of it would take an aligned link out of sync.
  logic in_range_q;
  logic fits_q;
  logic tests_mismatch;

  sey_tmr_reg #(
      .Width     (2),
      .ResetValue('0)
  ) u_tests (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       ({auto_in_range, auto_in_range & (auto_delay == current.delay)}),
      .q_o       ({in_range_q, fits_q}),
      .mismatch_o(tests_mismatch)
  );

  // sync tracking of an aligned link
  logic                    aligned_now;
  logic                    checking;
  logic [ConsecutiveW-1:0] consecutive_next;
  logic [ BlockCountW-1:0] in_block_next;
  logic                    missing_zero_next;
  logic [MarkerCountW-1:0] markers_next;
  logic [ConsecutiveW-1:0] consecutive_errored;
  logic [ BlockCountW-1:0] in_block_errored;
  logic                    consecutive_reach;
  logic                    block_reach;
  logic                    marker_reach;
  logic                    consecutive_hit;
  logic                    block_hit;
  logic                    marker_hit;
  logic                    input_loss;
  logic                    moved;
  logic                    sync_loss;
  logic                    out_of_sync;
  logic                    errored_out;

  assign aligned_now = current.state == LinkAligned;
  assign checking = aligned_now & running_i & ~realign_i;

  // The counts and thresholds are compared as if this word were errored, so the
  // decoded word only gates the results and the compares stay off the decode path.
  assign consecutive_errored = (current.consecutive == '1) ? current.consecutive :
      current.consecutive + ConsecutiveW'(1);
  assign in_block_errored = (aligned_count_i[BlockW-1:0] == '0) ? BlockCountW'(1) :
      current.in_block + BlockCountW'(1);
  assign consecutive_reach = consecutive_errored >= err_consecutive_i;
  assign block_reach = {1'b0, in_block_errored} >= err_in_span_i;

  always_comb begin
    if (errored) begin
      consecutive_next = consecutive_errored;
      in_block_next    = in_block_errored;
    end else begin
      consecutive_next = '0;
      in_block_next    = (aligned_count_i[BlockW-1:0] == '0) ? '0 : current.in_block;
    end

    if (at_zero) begin
      missing_zero_next = ~marker;
      markers_next      = '0;
    end else begin
      missing_zero_next = current.missing_zero;
      if (marker && current.markers != '1) begin
        markers_next = current.markers + MarkerCountW'(1);
      end else begin
        markers_next = current.markers;
      end
    end
  end

  // the last crossing of an orbit is never crossing 0, so only the marker picks the count
  assign marker_reach = marker ? current.markers == '0 : current.markers == MarkerCountW'(1);
  assign consecutive_hit = errored & consecutive_reach;
  assign block_hit = errored & block_reach;
  assign marker_hit = at_end & current.missing_zero & marker_reach;
  assign input_loss = word_i.restart | word_i.slip;
  assign sync_loss = aligned_now & running_i &
      (input_loss | consecutive_hit | block_hit | marker_hit | moved);
  assign out_of_sync = sync_loss & ~realign_i;

  // the word that takes the link out of sync is delivered errored
  assign errored_out = errored | out_of_sync;

  // search at the delay-line input
  lane_t                    run;
  lane_t                    search;
  logic                     arrival_match;
  logic                     slot;
  logic  [             1:0] expected_now;
  logic  [             1:0] crossing_in;
  logic                     marker_in;
  logic                     crossing_ok;
  logic                     lack;
  logic                     held_slot;
  logic  [             1:0] held_expected;
  logic                     held_readable;
  logic                     held_errored;
  logic                     new_readable;
  logic                     readable;
  logic                     errored_in;
  logic                     search_block_start;
  logic  [ConsecutiveW-1:0] search_consecutive_errored;
  logic  [ BlockCountW-1:0] search_in_block_errored;
  logic                     search_reach;
  logic                     run_end;

  // the measurement takes the word of its first crossing as the first word of a new run
  assign run = measure_i ? run_cleared(current) : current;

  // The expectation, the slot and the thresholds come from registered state only,
  // so the input word reaches the state register through a few gates.
  assign arrival_match = arrival_count_i == current.arrival;
  assign slot = run.known & arrival_match;
  assign expected_now = slot ? 2'd0 : run.expected;
  assign search_block_start = arrival_count_i[BlockW-1:0] == '0;
  assign search_consecutive_errored = (run.search_consecutive == '1) ? run.search_consecutive :
      run.search_consecutive + ConsecutiveW'(1);
  assign search_in_block_errored = search_block_start ? BlockCountW'(1) :
      run.search_in_block + BlockCountW'(1);
  assign search_reach = (search_consecutive_errored >= err_consecutive_i) |
      ({1'b0, search_in_block_errored} >= err_in_span_i);

  assign crossing_in = stub_bx_lsb(word_i.stub);
  assign marker_in = stub_bc0(word_i.stub);
  assign lack = clean_in & ~marker_in;

  // A marker is judged by its own 00, other words by the expectation once there is
  // an arrival. The verdicts and the state update take the word against the held
  // run, and only the search takes it against the run that a measurement starts,
  // which keeps the realign start off the paths to the event ports. A measurement
  // never starts while the sequencer runs or admits, so the two agree wherever a
  // verdict is given.
  assign held_slot = current.known & arrival_match;
  assign held_expected = held_slot ? 2'd0 : current.expected;
  assign crossing_ok = ~current.known | (crossing_in == held_expected);
  assign held_readable = clean_in & (marker_in ? crossing_in == 2'd0 : crossing_ok);
  assign held_errored = ~held_readable | (current.known & (marker_in != arrival_match));
  assign new_readable = clean_in & (~marker_in | (crossing_in == 2'd0));
  assign readable = measure_i ? new_readable : held_readable;
  assign errored_in = measure_i ? ~new_readable : held_errored;
  assign run_end = input_loss | (errored_in & search_reach);

  // a word that confirms an arrival other than the one the delay was set from
  assign moved = held_slot & held_readable & marker_in & ~fits_q;

  always_comb begin
    search = run;

    if (errored_in) begin
      search.search_consecutive = search_consecutive_errored;
      search.search_in_block    = search_in_block_errored;
    end else begin
      search.search_consecutive = '0;
      search.search_in_block    = search_block_start ? '0 : run.search_in_block;
    end

    search.expected = expected_now + 2'd1;

    // While the arrivals are frozen no marker gives or becomes the arrival. A marker
    // elsewhere then counts as two, so that no marker of that orbit can become it later.
    if (!run.known) begin
      if (readable && marker_in && !freeze_i) begin
        search.arrival  = arrival_count_i;
        search.known    = 1'b1;
        search.others   = '0;
        search.expected = 2'd1;
      end
    end else if (arrival_match) begin
      // a lack is judged whatever its LSBs, so a slip that moves them is found here too
      if (readable && marker_in) begin
        search.confirmed = 1'b1;
        search.others    = '0;
      end else if (lack) begin
        search.confirmed = 1'b0;
        search.others    = '0;
        if (run.others == MarkerCountW'(1) && !freeze_i) begin
          search.arrival = run.other;
        end
      end
    end else if (readable && marker_in) begin
      if (run.others == '0) begin
        search.other = arrival_count_i;
      end
      if (freeze_i) begin
        search.others = MarkerCountW'(2);
      end else if (run.others != MarkerCountW'(2)) begin
        search.others = run.others + MarkerCountW'(1);
      end
    end

    if (run_end) begin
      search = run_cleared(search);
    end
  end

  // state update, applied at the tick
  logic searching;
  logic readmit;
  logic admitted;

  assign searching = (current.state == LinkMasked) | (current.state == LinkOutOfRange);

  always_comb begin
    next          = search;
    readmit       = 1'b0;
    admitted      = 1'b0;

    // the output of the next tick uses the delay this tick's read was made with
    next.selected = total_delay;

    if (!enable_i) begin
      next       = run_cleared(next);
      next.state = LinkDisabled;
    end else if (realign_i) begin
      next.state = LinkMasked;
    end else if (current.state == LinkDisabled) begin
      next.state = LinkMasked;
    end else if (apply_i) begin
      if (span_i) begin
        next.delay = auto_delay;
      end
    end else if (admit_i) begin
      if (span_i && participating_i && current.confirmed) begin
        next.state = LinkAligned;
        admitted   = 1'b1;
      end else if (participating_i && !span_i && current.confirmed && !held_errored) begin
        next.state = LinkOutOfRange;
      end else begin
        next.state = LinkMasked;
      end
    end else if (checking) begin
      next.consecutive  = consecutive_next;
      next.in_block     = in_block_next;
      next.missing_zero = missing_zero_next;
      next.markers      = markers_next;
      if (out_of_sync) begin
        next.state = LinkMasked;
        if (current.known && in_range_q) begin
          next.delay = auto_delay;
        end
      end
    end else if (running_i && searching) begin
      if (resync_i && current.state == LinkOutOfRange) begin
        next       = run_cleared(next);
        next.state = LinkMasked;
      end else if (current.state == LinkOutOfRange) begin
        // out of range while the arrival stays confirmed
        if (!search.confirmed) begin
          next.state = LinkMasked;
        end
      end else if (current.known && in_range_q) begin
        // the delay follows the arrival while the link is masked and must
        // have settled one tick before the link is admitted, so the read
        // made in the admitting tick already uses it
        next.delay = auto_delay;
        if (current.confirmed && !held_errored && fits_q) begin
          next.state = LinkAligned;
          readmit    = 1'b1;
          admitted   = 1'b1;
        end
      end else if (current.confirmed && !held_errored) begin
        next.state = LinkOutOfRange;
      end
    end

    // a partial first orbit and the first block start clean
    if (admitted) begin
      next.consecutive  = '0;
      next.in_block     = '0;
      next.missing_zero = 1'b0;
      next.markers      = '0;
    end
  end

  sey_tmr_reg #(
      .Width     (LaneW),
      .ResetValue('0)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (tick_i),
      .d_i       (next),
      .q_o       (current_bits),
      .mismatch_o(state_mismatch)
  );

  assign seu_o   = state_mismatch | tests_mismatch;

  assign current = lane_t'(current_bits);

  // aligned word, or the pattern word that replaces it
  aligned_word_t word_q;
  aligned_word_t word_next;
  aligned_word_t word_d;

  always_comb begin
    word_next.stub = delayed.stub;
    if (!aligned_now) begin
      word_next = '{status: StatusMasked, stub: '0};
    end else if (errored_out) begin
      word_next.status = StatusErrored;
    end else if (stub_valid(delayed.stub)) begin
      word_next.status = StatusValid;
    end else begin
      word_next.status = StatusEmpty;
    end
  end

  assign word_d = inject_i ? inject_word_i : word_next;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_q <= '{status: StatusMasked, stub: '0};
    end else if (tick_i) begin
      word_q <= word_d;
    end
  end

  // counters
  logic [AlignCountersPerLink-1:0] counter_event;

  always_comb begin
    counter_event                       = '0;
    counter_event[AlignCntErrored]      = aligned_now & errored_out;
    counter_event[AlignCntOutOfSync]    = out_of_sync;
    counter_event[AlignCntReadmit]      = readmit;
    counter_event[AlignCntBc0Misplaced] = aligned_now & marker_misplaced;
  end

  // The events reach the counters one cycle late, which ends the state paths at a
  // register here. A clear acts at once and again on the event that follows it, so
  // the counts are those of the ticks, as without the delay.
  logic [AlignCountersPerLink-1:0] counter_event_q;
  logic [AlignCountersPerLink-1:0] counter_clear_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      counter_event_q <= '0;
      counter_clear_q <= '0;
    end else begin
      counter_event_q <= tick_i ? counter_event : '0;
      counter_clear_q <= counter_clear_i;
    end
  end

  for (genvar index = 0; index < AlignCountersPerLink; index++) begin : gen_counter
    logic [CounterW-1:0] count_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else if (counter_clear_i[index] || counter_clear_q[index]) begin
        count_q <= '0;
      end else if (counter_event_q[index] && count_q != '1) begin
        count_q <= count_q + CounterW'(1);
      end
    end

    assign counter_o[index] = count_q;
  end

  // The event pulses leave the lane without the realign term, which the aligner
  // applies once after their OR to keep the realign start off the port paths. A
  // running sequencer excludes apply and admit, so realign_i is the only term of
  // the state update that the out-of-range pulse leaves out.
  logic range_found;

  assign range_found = enable_i & running_i & (current.state == LinkMasked) & current.confirmed &
      ~in_range_q & ~held_errored;

  // outputs
  assign word_o = word_q;
  assign position_o = stub_position(word_d.stub);
  assign state_o = current.state;
  assign delay_o = total_delay;
  assign arrival_o = current.arrival;
  assign known_o = current.known;
  assign confirmed_o = current.confirmed;
  assign search_errored_o = errored_in;
  assign errored_o = tick_i & aligned_now & errored;
  assign ecc_single_o = tick_i & aligned_now & from_ram & stored_single_q;
  assign ecc_double_o = tick_i & aligned_now & from_ram & stored_double_q;
  assign sync_loss_o = tick_i & sync_loss;
  assign sync_cause_o = tick_i & aligned_now & running_i & (input_loss | marker_hit | moved);
  assign range_found_o = tick_i & range_found;

endmodule
