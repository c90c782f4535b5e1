module tb_matcher;
  import sey_pkg::*;
  import tb_matcher_pkg::*;

  localparam int OrbitLength = 3564;

  typedef enum int {
    CycleXing,
    CycleFirst,
    CycleStretch
  } cycle_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #6.25 clk = ~clk;

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_row_if latency_row ();
  sey_ring_if ring ();
  sey_ebuf_if ebuf ();
  sey_return_if ret ();

  logic       accept_pulse;
  logic       lost_pulse;
  logic       matcher_seu;
  logic       buffer_seu;
  logic       throttle;
  logic [6:0] in_use;
  logic [1:0] ecc_single;
  logic [1:0] ecc_double;

  sey_trigger_matcher u_matcher (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .timing  (timing),
      .cfg     (cfg),
      .row     (latency_row),
      .ring    (ring),
      .accept_o(accept_pulse),
      .lost_o  (lost_pulse),
      .seu_o   (matcher_seu)
  );

  sey_event_buffer u_buffer (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg         (cfg),
      .ring        (ring),
      .ebuf        (ebuf),
      .ret         (ret),
      .throttle_o  (throttle),
      .in_use_o    (in_use),
      .ecc_single_o(ecc_single),
      .ecc_double_o(ecc_double),
      .seu_o       (buffer_seu)
  );

  // results
  int passed = 0;
  int failed = 0;
  string test_name;

  function automatic void check(bit condition, string text);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %0t: %s", $time, text);
    end
  endfunction

  readout_model model = new(WindowCredits, RunEntries);

  // stimulus knobs, set by the test sequence
  int accept_percent = 0;
  bit accept_every = 0;
  int pending_command = 0;
  int stretch_percent = 0;
  int valid_percent = 45;
  int errored_percent = 8;
  int masked_percent = 7;
  int stale_left = 0;
  int stale_after_apply = 0;
  int desc_ready_percent = 100;
  int item_ready_percent = 100;
  bit sink_stop = 0;
  bit hold_last = 0;
  int release_crossing = -1;
  int window_shadow = 3;
  bit shadow_armed = 0;
  int window_next = -1;
  int trunc_change_percent = 0;
  int return_delay_max = 0;

  // crossing state
  cycle_e cycle_kind;
  cycle_e cycle_next;
  int crossing = -1;
  int crossings_total = 0;
  int evt_counter = 0;
  int restart_counter = 0;
  int bx_counter = 0;
  int accepts_total = 0;
  int accepts_added = 0;
  bit command_l1a[int];
  bit command_reset[int];
  int command_evt[int];
  int command_restarts[int];
  int command_bx[int];
  int trunc_in[int];
  bit credit_returned[int];

  // sink state
  bit collecting = 0;
  expect_desc_t current;
  expect_item_t items[$];
  int events_received = 0;
  int descriptors_received = 0;
  int desc_errors_received = 0;
  int ring_double_links[int];
  int ecc_single_count[2];
  int ecc_double_count[2];
  int throttle_crossings = 0;
  int accept_pulses = 0;
  int lost_pulses = 0;
  int seu_pulses = 0;
  int seu_upsets = 0;
  int item_cycles = 0;
  int item_beats = 0;
  bit seu_before = 0;
  int max_in_use = 0;
  int expected_next_evt = 0;
  int ring_address_of[int];
  bit throttle_want = 0;
  bit desc_ready_q = 0;
  bit item_ready_q = 0;
  bit hold_last_q = 0;
  int accept_requests = 0;

  function automatic int clamp_trunc(int value);
    if (value == 0) return 1;
    if (value > TruncMax) return TruncMax;
    return value;
  endfunction

  function automatic int clamp_window(int value);
    if (value == 0) return 1;
    if (value > WindowMax) return WindowMax;
    return value;
  endfunction

  function automatic aligned_row_t random_row(bit stale);
    aligned_row_t value;
    for (int link = 0; link < NumLinks; link++) begin
      int pick;
      pick = $urandom_range(99);
      value[link].stub = $urandom();
      if (stale) begin
        value[link] = '{status: StatusErrored, stub: '0};
      end else if (pick < valid_percent) begin
        value[link].status = StatusValid;
      end else if (pick < valid_percent + errored_percent) begin
        value[link].status = StatusErrored;
      end else if (pick < valid_percent + errored_percent + masked_percent) begin
        value[link] = '{status: StatusMasked, stub: '0};
      end else begin
        value[link].status = StatusEmpty;
      end
    end
    return value;
  endfunction

  // descriptor and item checks against the model
  task automatic take_desc();
    expect_desc_t want;
    desc_t got;
    run_desc_t run_want;
    // the ring start address is the design's own choice and is checked through the items
    /* verilator lint_off UNUSEDSIGNAL */
    window_desc_t body;
    /* verilator lint_on UNUSEDSIGNAL */
    got  = ebuf.desc;
    body = window_desc_t'(got.body);
    check(!collecting, "descriptor taken while window items are pending");
    if (model.expected.size() == 0) begin
      check(0, $sformatf("descriptor evt %0d with none expected", got.evt));
      return;
    end
    want = model.expected.pop_front();
    descriptors_received++;
    if (want.both_copies_bad) begin
      check(ebuf.desc_error, $sformatf("descriptor error expected for evt %0d", want.evt));
      desc_errors_received++;
    end else begin
      check(!ebuf.desc_error, $sformatf("descriptor error on evt %0d", want.evt));
      check(got.is_run == want.is_run, $sformatf(
            "kind of evt %0d: got run %0d", want.evt, got.is_run));
      check(got.evt == EvtW'(want.evt), $sformatf("evt: got %0d want %0d", got.evt, want.evt));
      check(got.evt_restart == want.restart, $sformatf(
            "restart of evt %0d: got %0d want %0d", want.evt, got.evt_restart, want.restart));
      check(got.restarts == RestartsW'(want.restarts), $sformatf(
            "restart count of evt %0d: got %0d want %0d", want.evt, got.restarts, want.restarts));
      if (want.is_run) begin
        run_want = '{rows: WindowW'(want.rows), count: RunCountW'(want.count)};
        check(got.body == WindowDescW'(run_want), $sformatf(
              "run at evt %0d: %h, want count %0d window %0d",
              want.evt,
              got.body,
              want.count,
              want.rows
              ));
      end else begin
        check(body.bx == BxW'(want.bx), $sformatf("bx of evt %0d", want.evt));
        check(body.rows == WindowW'(want.rows), $sformatf("rows of evt %0d", want.evt));
        check(body.error_summary == NumLinks'(want.error_summary), $sformatf(
              "error summary of evt %0d: got %h want %h",
              want.evt,
              body.error_summary,
              want.error_summary
              ));
        check(body.link_mask == NumLinks'(want.link_mask), $sformatf(
              "link mask of evt %0d", want.evt));
        check(body.stub_count == StubCountW'(want.stub_count), $sformatf(
              "stub count of evt %0d: got %0d want %0d", want.evt, body.stub_count, want.stub_count
              ));
        check(body.stale == want.stale, $sformatf("stale of evt %0d", want.evt));
        check(body.trunc_limit == StubCountW'(want.trunc_limit), $sformatf(
              "truncation limit of evt %0d: got %0d want %0d",
              want.evt,
              body.trunc_limit,
              want.trunc_limit
              ));
      end
    end
    if (!want.restart && !want.both_copies_bad) begin
      check(want.evt == expected_next_evt, $sformatf(
            "event counter %0d follows %0d", want.evt, expected_next_evt));
    end
    check(ebuf.desc_run == want.is_run, $sformatf("entry kind of evt %0d", want.evt));
    expected_next_evt = (want.evt + (want.is_run ? want.count : 1)) % (1 << EvtW);
    events_received += want.is_run ? want.count : 1;
    // the event buffer returns the entry of a run of no events itself
    if (want.is_run && !want.both_copies_bad && want.count == 0) begin
      model.runs_used--;
    end
    if (!want.is_run && !want.both_copies_bad) begin
      current = want;
      model.window_items(want, ring_double_links, items);
      collecting = 1;
    end
  endtask

  task automatic take_item();
    expect_item_t want;
    check(collecting, "item outside a window");
    if (!collecting || items.size() == 0) return;
    want = items.pop_front();
    check(
        ebuf.item_is_xing == want.is_xing && ebuf.item_last == want.last &&
              ebuf.item_data == want.data && ebuf.item_errored == want.errored &&
              ebuf.item_ring_error == want.ring_error &&
              (want.is_xing || ebuf.item_link == LinkIdxW'(want.link)),
        $sformatf(
        "item of evt %0d: got xing %0d last %0d data %h err %0d link %0d, want %0d %0d %h %0d %0d",
        current.evt,
        ebuf.item_is_xing,
        ebuf.item_last,
        ebuf.item_data,
        ebuf.item_errored,
        ebuf.item_link,
        want.is_xing,
        want.last,
        want.data,
        want.errored,
        want.link
        ));
    if (want.last) collecting = 0;
  endtask

  // Sink returns. A fragment returns its credit or run entry when its last word is taken, which
  // is the last item of a window and the descriptor of a run or of an entry that failed to decode.
  // With return_delay_max set, each return waits 1 to that many cycles, as behind a slow output.
  typedef struct {
    longint due;
    bit     run;
  } return_t;

  return_t returns_waiting[$];
  longint  cycle_count = 0;
  logic [ReturnCreditsW-1:0] delayed_credits_q = '0;
  logic [ReturnRunsW-1:0] delayed_runs_q = '0;
  int return_delay_q = 0;
  logic desc_take_now;
  logic credit_now;
  logic run_now;
  logic [RunCountW-1:0] offered_count;

  assign desc_take_now = ebuf.desc_valid && ebuf.desc_ready;
  assign offered_count = ebuf.desc.body[RunCountW-1:0];
  assign credit_now = (ebuf.item_valid && ebuf.item_ready && ebuf.item_last) ||
      (desc_take_now && ebuf.desc_error && !ebuf.desc_run);
  assign run_now = desc_take_now && ebuf.desc_run && (ebuf.desc_error || offered_count != '0);
  assign ret.credits = delayed_credits_q +
      ReturnCreditsW'(return_delay_q == 0 && credit_now === 1'b1);
  assign ret.runs = delayed_runs_q + ReturnRunsW'(return_delay_q == 0 && run_now === 1'b1);

  task automatic sink_returns();
    int credits_due;
    int runs_due;
    model.credits_used -= int'(ret.credits);
    model.runs_used -= int'(ret.runs);
    if (ret.credits != '0) credit_returned[crossing] = 1;
    if (return_delay_q != 0) begin
      if (credit_now) begin
        returns_waiting.push_back('{due: cycle_count + longint'($urandom_range(1, return_delay_q)), run: 0});
      end
      if (run_now) begin
        returns_waiting.push_back('{due: cycle_count + longint'($urandom_range(1, return_delay_q)), run: 1});
      end
    end
    credits_due = 0;
    runs_due = 0;
    for (int index = 0; index < returns_waiting.size(); index++) begin
      if (returns_waiting[index].due <= cycle_count + 1) begin
        if (returns_waiting[index].run) runs_due++;
        else credits_due++;
        returns_waiting.delete(index);
        index--;
      end
    end
    delayed_credits_q <= ReturnCreditsW'(credits_due);
    delayed_runs_q <= ReturnRunsW'(runs_due);
    return_delay_q <= return_delay_max;
  endtask

  // clocked testbench: model step, sink, next cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_kind <= CycleStretch;
      throttle_want = 0;
      timing.xing <= 1'b0;
      timing.l1a <= 1'b0;
      timing.ecr <= 1'b0;
      timing.resync <= 1'b0;
      latency_row.strobe <= 1'b0;
      desc_ready_q <= 0;
      item_ready_q <= 0;
      hold_last_q <= 0;
      check(!ebuf.desc_valid && !ebuf.item_valid && !throttle, "output valid in reset");
      returns_waiting.delete();
      delayed_credits_q <= '0;
      delayed_runs_q <= '0;
    end else begin
      // the crossing before this phase-0 cycle is processed now
      if (cycle_kind == CycleXing && crossing >= 1) begin
        check(int'(in_use) == model.in_use(), $sformatf(
              "in use at crossing %0d: got %0d want %0d", crossing, in_use, model.in_use()));
        if (model.in_use() > max_in_use) max_in_use = model.in_use();
        model.step(crossing - 1, command_l1a[crossing-1], command_reset[crossing-1],
                   command_evt[crossing-1], command_restarts[crossing-1], command_bx[crossing-1],
                   clamp_window(int'(cfg.window)), trunc_in[crossing-1],
                   credit_returned.exists(crossing - 1));
      end

      // throttle follows the entries in use of the cycle before, with hysteresis
      check(throttle == throttle_want, $sformatf("throttle at crossing %0d", crossing));
      if (int'(in_use) >= int'(cfg.throttle_high)) throttle_want = 1;
      else if (int'(in_use) <= int'(cfg.throttle_low)) throttle_want = 0;
      if (cycle_kind == CycleFirst && throttle) throttle_crossings++;

      // ring address of each written row, for the ecc test
      if (ring.row_we) ring_address_of[crossing-1] = int'(ring.row_addr);

      // sink
      if (ebuf.desc_valid && ebuf.desc_ready) take_desc();
      if (collecting && item_ready_percent == 100 && !sink_stop && !hold_last_q) begin
        item_cycles++;
        if (ebuf.item_valid) item_beats++;
      end
      if (ebuf.item_valid && ebuf.item_ready) take_item();
      sink_returns();
      cycle_count++;
      if (accept_pulse) accept_pulses++;
      if (lost_pulse) lost_pulses++;
      if ((matcher_seu || buffer_seu) && !seu_before) seu_pulses++;
      seu_before = matcher_seu || buffer_seu;
      if (ecc_single[0]) ecc_single_count[0]++;
      if (ecc_single[1]) ecc_single_count[1]++;
      if (ecc_double[0]) ecc_double_count[0]++;
      if (ecc_double[1]) ecc_double_count[1]++;

      // quiet is sampled in the first phase-1 cycle, as the fast command unit does
      if (cycle_kind == CycleFirst) begin
        bit quiet;
        quiet = model.quiet(command_l1a[crossing]);
        check(timing.quiet == quiet, $sformatf(
              "quiet at crossing %0d: got %0d want %0d", crossing, timing.quiet, quiet));
        if (shadow_armed && quiet) begin
          window_next  = window_shadow;
          shadow_armed = 0;
        end
      end

      // next cycle
      timing.xing <= 1'b0;
      timing.l1a <= 1'b0;
      timing.ecr <= 1'b0;
      timing.resync <= 1'b0;
      latency_row.strobe <= 1'b0;
      case (cycle_kind)
        CycleXing: cycle_next = CycleFirst;
        CycleFirst: cycle_next = ($urandom_range(99) < stretch_percent) ? CycleStretch : CycleXing;
        default: cycle_next = CycleXing;
      endcase
      cycle_kind <= cycle_next;

      // a TRUNC_LIMIT write acts from the phase-0 cycle of a crossing, as the register file applies it
      if (cycle_next == CycleXing) begin
        int trunc_written;
        trunc_written = int'(cfg.trunc_limit);
        if ($urandom_range(99) < trunc_change_percent) begin
          trunc_written = $urandom_range(0, 255);
          cfg.trunc_limit <= StubCountW'(trunc_written);
        end
        timing.xing <= 1'b1;
        crossing = crossing + 1;
        trunc_in[crossing] = clamp_trunc(trunc_written);
        crossings_total++;
        bx_counter = (bx_counter + 1) % OrbitLength;
        if (window_next >= 0) begin
          cfg.window <= WindowW'(window_next);
          window_next = -1;
          stale_left  = stale_after_apply;
        end
      end

      if (cycle_next == CycleFirst) begin
        bit l1a;
        bit reset_command;
        aligned_row_t value;
        bit stale;
        l1a = accept_every || accept_requests > 0 || ($urandom_range(99) < accept_percent);
        if (accept_requests > 0) accept_requests--;
        reset_command = pending_command != 0;
        if (reset_command) begin
          timing.ecr <= pending_command == 1;
          timing.resync <= pending_command == 2;
          if (pending_command == 2) shadow_armed = 1;
          evt_counter = 0;
          restart_counter = (restart_counter + 1) % (1 << RestartsW);
          pending_command = 0;
        end
        command_l1a[crossing] = l1a;
        command_reset[crossing] = reset_command;
        command_bx[crossing] = bx_counter;
        command_evt[crossing] = evt_counter;
        command_restarts[crossing] = restart_counter;
        timing.l1a <= l1a;
        timing.evt <= EvtW'(evt_counter);
        timing.restarts <= RestartsW'(restart_counter);
        timing.bx  <= BxW'(bx_counter);
        if (l1a) begin
          evt_counter = (evt_counter + 1) % (1 << EvtW);
          accepts_total++;
        end
        stale = stale_left > 0;
        if (stale_left > 0) stale_left--;
        value = random_row(stale);
        model.rows[crossing] = value;
        model.stale_rows[crossing] = stale;
        latency_row.row <= value;
        latency_row.stale <= stale;
        latency_row.strobe <= 1'b1;
      end

      if (release_crossing >= 0 && crossing >= release_crossing) begin
        hold_last = 0;
        release_crossing = -1;
      end
      hold_last_q  <= hold_last;
      desc_ready_q <= !sink_stop && ($urandom_range(99) < desc_ready_percent);
      item_ready_q <= !sink_stop && ($urandom_range(99) < item_ready_percent);
    end
  end

  // the held last item keeps its window's credit taken
  assign ebuf.desc_ready = desc_ready_q;
  assign ebuf.item_ready = item_ready_q && !(hold_last_q && ebuf.item_last);

  // watchdog
  int cycles = 0;
  int watchdog_limit = 400000;

  always @(posedge clk) begin
    cycles++;
    if (cycles > watchdog_limit) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  // helpers for the sequences
  task automatic wait_crossings(int count);
    int target;
    target = crossings_total + count;
    while (crossings_total < target) @(posedge clk);
  endtask

  task automatic drain();
    accept_every = 0;
    accept_percent = 0;
    sink_stop = 0;
    hold_last = 0;
    desc_ready_percent = 100;
    item_ready_percent = 100;
    wait_crossings(40);
    while (model.expected.size() != 0 || collecting || model.in_use() != 0 ||
           model.run_active || model.ended.size() != 0) begin
      @(posedge clk);
    end
    wait_crossings(4);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (6) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // bit flips on the macro models, by hierarchical path
  task automatic flip_desc(bit copy, int entry, int bit_index);
    bit tile;
    tile = bit_index >= 64;
    case ({
      copy, tile
    })
      2'b00:
      u_buffer.u_desc_queue.gen_copy[0].u_ram.gen_tile[0].gen_macro.u_macro.flip_bit(
          entry, bit_index % 64);
      2'b01:
      u_buffer.u_desc_queue.gen_copy[0].u_ram.gen_tile[1].gen_macro.u_macro.flip_bit(
          entry, bit_index % 64);
      2'b10:
      u_buffer.u_desc_queue.gen_copy[1].u_ram.gen_tile[0].gen_macro.u_macro.flip_bit(
          entry, bit_index % 64);
      default:
      u_buffer.u_desc_queue.gen_copy[1].u_ram.gen_tile[1].gen_macro.u_macro.flip_bit(
          entry, bit_index % 64);
    endcase
  endtask

  task automatic flip_ring(int address, int bit_index);
    int tile;
    tile = bit_index / 64;
    case (tile)
      0: u_buffer.u_ring.u_ram.gen_tile[0].gen_macro.u_macro.flip_bit(address, bit_index % 64);
      1: u_buffer.u_ring.u_ram.gen_tile[1].gen_macro.u_macro.flip_bit(address, bit_index % 64);
      2: u_buffer.u_ring.u_ram.gen_tile[2].gen_macro.u_macro.flip_bit(address, bit_index % 64);
      3: u_buffer.u_ring.u_ram.gen_tile[3].gen_macro.u_macro.flip_bit(address, bit_index % 64);
      4: u_buffer.u_ring.u_ram.gen_tile[4].gen_macro.u_macro.flip_bit(address, bit_index % 64);
      5: u_buffer.u_ring.u_ram.gen_tile[5].gen_macro.u_macro.flip_bit(address, bit_index % 64);
      6: u_buffer.u_ring.u_ram.gen_tile[6].gen_macro.u_macro.flip_bit(address, bit_index % 64);
      7: u_buffer.u_ring.u_ram.gen_tile[7].gen_macro.u_macro.flip_bit(address, bit_index % 64);
      8: u_buffer.u_ring.u_ram.gen_tile[8].gen_macro.u_macro.flip_bit(address, bit_index % 64);
      9: u_buffer.u_ring.u_ram.gen_tile[9].gen_macro.u_macro.flip_bit(address, bit_index % 64);
      default:
      u_buffer.u_ring.u_ram.gen_tile[10].gen_macro.u_macro.flip_bit(address, bit_index % 64);
    endcase
  endtask

  `include "tb_matcher_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    cfg.window = WindowW'(3);
    cfg.trunc_limit = StubCountW'(TruncMax);
    cfg.throttle_high = 7'h30;
    cfg.throttle_low = 7'h20;
    trunc_change_percent = 5;
    apply_reset();
    run_test(test_name);
    drain();

    // every accept yields exactly one descriptor or run event
    check(events_received + model.unsent == accepts_total + accepts_added, $sformatf(
          "events received %0d, not sent %0d, accepts %0d and %0d added",
          events_received,
          model.unsent,
          accepts_total,
          accepts_added
          ));
    check(accept_pulses == accepts_total, $sformatf("accept pulses %0d", accept_pulses));
    check(lost_pulses == model.cover_lost, $sformatf(
          "lost pulses %0d, want %0d", lost_pulses, model.cover_lost));
    check(seu_pulses == seu_upsets, $sformatf("seu pulses %0d, upsets %0d", seu_pulses, seu_upsets
          ));
    check(model.model_errors == 0, "model consistency");
    foreach (model.error_text[index]) $display("model: %s", model.error_text[index]);
    $display("%s: %0d crossings, %0d accepts, %0d descriptors, max in use %0d", test_name,
             crossings_total, accepts_total, descriptors_received, max_in_use);
    $display(
        "cover: lost %0d, run end by credit %0d, by reset %0d, when full %0d, continued %0d, waited %0d",
        model.cover_lost, model.cover_run_end_credit, model.cover_run_end_reset,
        model.cover_run_end_full, model.cover_run_continues, model.cover_run_waits);
    $display("items in %0d of %0d cycles with the sink always ready", item_beats, item_cycles);
    $display("cover: credit returned at a close during a run %0d, throttle crossings %0d",
             model.cover_credit_return_at_close, throttle_crossings);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

endmodule
