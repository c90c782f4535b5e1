module tb_prbs;
  import sey_pkg::*;

  localparam int SeqLen = PrbsOrder;
  localparam int CounterMax = (1 << CounterW) - 1;

  // the pattern unit on its own, with the check counters and the crossing count
  `include "tb_pattern_unit.svh"

  // transmitters: one PRBS-31 generator per link, stepped one bit at a time
  logic [SeqLen-1:0] generator[NumLinks];

  function automatic logic next_bit(int link);
    logic value;
    value = generator[link][SeqLen-1] ^ generator[link][PrbsTap-1];
    generator[link] = {generator[link][SeqLen-2:0], value};
    return value;
  endfunction

  function automatic stub_t next_pair(int link);
    stub_t pair;
    for (int index = StubW - 1; index >= 0; index--) pair[index] = next_bit(link);
    return pair;
  endfunction

  // place link n at bit offset `offset` of the sequence against its pairs
  task automatic seed_link(int link, int offset);
    generator[link] = SeqLen'($urandom()) | SeqLen'(1);
    repeat (offset) void'(next_bit(link));
  endtask

  // reference checker, bit-serial on the received stream
  typedef struct {
    logic              enabled;
    logic [SeqLen-1:0] received;
    int                known;
    logic              locked;
    int                run;
    int                errors;
    int                losses;
  } model_t;

  model_t model[NumLinks];

  function automatic void model_reset(int link);
    model[link].enabled = 1'b0;
    model[link].known = 0;
    model[link].locked = 1'b0;
    model[link].run = 0;
    model[link].errors = 0;
    model[link].losses = 0;
  endfunction

  function automatic void model_pair(int link, rx_stub_t word, output logic error_event,
                                     output logic loss_event);
    logic errored;
    error_event = 1'b0;
    loss_event  = 1'b0;
    if (!model[link].enabled) begin
      model[link].known = 0;
      model[link].locked = 1'b0;
      model[link].run = 0;
      return;
    end
    errored = !word.present || word.rx_error || word.parity_error;
    if (word.present) begin
      for (int index = StubW - 1; index >= 0; index--) begin
        logic received;
        received = word.stub[index];
        if (model[link].known < PrbsOrder) begin
          errored = 1'b1;
        end else if (received != (model[link].received[PrbsOrder-1] ^
                                  model[link].received[PrbsTap-1])) begin
          errored = 1'b1;
        end
        model[link].received = {model[link].received[SeqLen-2:0], received};
        if (model[link].known < PrbsOrder) model[link].known++;
      end
    end
    if (!model[link].locked) begin
      if (errored) begin
        model[link].run = 0;
      end else if (++model[link].run == PrbsLockPairs) begin
        model[link].locked = 1'b1;
        model[link].run = 0;
      end
    end else if (!errored) begin
      model[link].run = 0;
    end else begin
      error_event = 1'b1;
      if (model[link].errors < CounterMax) model[link].errors++;
      if (++model[link].run == PrbsLossPairs) begin
        loss_event = 1'b1;
        model[link].locked = 1'b0;
        model[link].run = 0;
        if (model[link].losses < CounterMax) model[link].losses++;
      end
    end
  endfunction

  // per-crossing stimulus: the pair of each link and what happens to it
  typedef enum int {
    Clean,
    FlipBits,
    Missing,
    Restart,
    BadStatus,
    BadParity
  } fault_e;

  fault_e fault[NumLinks];
  stub_t flip_mask[NumLinks];
  logic [NumLinks-1:0] clear_errors;
  logic [NumLinks-1:0] clear_losses;
  logic clear_all;

  function automatic void clean_crossing();
    for (int link = 0; link < NumLinks; link++) begin
      fault[link] = Clean;
      flip_mask[link] = '0;
    end
    clear_errors = '0;
    clear_losses = '0;
    clear_all = 1'b0;
  endfunction

  // Each link's word register takes its pair at the link's read phase: at the end of the strobe
  // cycle for phase 0, or at the end of the cycle after it in the crossing before for phase 1. The
  // pair delivered in a crossing is the one in the register in the cycle after the strobe.
  logic [NumLinks-1:0] read_phase;
  rx_stub_t [NumLinks-1:0] word_row;
  logic [NumLinks-1:0] locked_seen;
  logic [NumLinks-1:0] locked_shown;
  logic pending_error;
  logic pending_loss;

  task automatic check_state(string cycle_name, logic [NumLinks-1:0] expected_locked);
    for (int link = 0; link < NumLinks; link++) begin
      check(prbs.locked[link] == expected_locked[link], $sformatf(
            "link %0d locked %b in the %s cycle, expected %b",
            link,
            prbs.locked[link],
            cycle_name,
            expected_locked[link]
            ));
      check(
          int'(prbs.error_count[link]) == model[link].errors && int'(prbs.lock_loss_count[link])
            == model[link].losses,
          $sformatf(
          "link %0d counters %0d/%0d in the %s cycle, expected %0d/%0d",
          link,
          prbs.error_count[link],
          prbs.lock_loss_count[link],
          cycle_name,
          model[link].errors,
          model[link].losses
          ));
    end
  endtask

  function automatic logic [NumLinks-1:0] model_locked();
    logic [NumLinks-1:0] locked;
    for (int link = 0; link < NumLinks; link++) begin
      locked[link] = model[link].enabled && model[link].locked;
    end
    return locked;
  endfunction

  // One crossing of two or three cycles. The counters and the lock state must show the pairs of
  // the crossings before in the strobe cycle and in the cycle after it, and the pair of this
  // crossing from the next cycle on. The monitor pulses of a crossing's pairs come in the cycle
  // after the strobe of the next crossing.
  task automatic run_crossing(int cycles = 2);
    rx_stub_t words[NumLinks];
    logic [NumLinks-1:0] error_pulse;
    logic [NumLinks-1:0] loss_pulse;
    for (int link = 0; link < NumLinks; link++) begin
      stub_t pair;
      pair = next_pair(link);
      words[link] = '0;
      words[link].stub = pair ^ flip_mask[link];
      words[link].present = 1'b1;
      words[link].order_error = $urandom_range(1);
      case (fault[link])
        Missing: begin
          words[link].present = 1'b0;
          words[link].slip = 1'b1;
          words[link].stub = $urandom();
        end
        Restart: begin
          words[link].present = 1'b0;
          words[link].restart = 1'b1;
          words[link].stub = $urandom();
        end
        BadStatus: words[link].rx_error = 1'b1;
        BadParity: words[link].parity_error = 1'b1;
        default:   ;
      endcase
    end

    // Strobe cycle. The counter port holds a clear through the cycle after it, and the clears
    // are written once per crossing, because Verilator 5.052 can lose the second of two
    // nonblocking writes to an interface signal made in one time step.
    for (int link = 0; link < NumLinks; link++) begin
      if (read_phase[link]) word_row[link] = words[link];
    end
    // one write of the whole row, because with --coverage-line Verilator 5.052 drops a nonblocking
    // write to one element of the interface's packed row made in this task.
    rx.word <= word_row;
    timing.xing <= 1'b1;
    timing.phase <= 1'b0;
    prbs.error_clear <= clear_errors | {NumLinks{clear_all}};
    prbs.lock_loss_clear <= clear_losses | {NumLinks{clear_all}};
    cfg.clear_counters <= clear_all;
    crossing++;
    @(negedge clk);
    check(!prbs_error && !prbs_lock_loss, "monitor pulse in the strobe cycle");
    check_state("strobe", locked_shown);
    @(posedge clk);

    // cycle after the strobe, in which every link's pair of this crossing is delivered
    for (int link = 0; link < NumLinks; link++) begin
      if (!read_phase[link]) word_row[link] = words[link];
    end
    rx.word <= word_row;
    timing.xing <= 1'b0;
    timing.phase <= 1'b1;
    cfg.clear_counters <= 1'b0;
    @(negedge clk);
    check(prbs_error == pending_error && prbs_lock_loss == pending_loss, $sformatf(
          "monitor pulses %b/%b in the cycle after the strobe, expected %b/%b",
          prbs_error,
          prbs_lock_loss,
          pending_error,
          pending_loss
          ));
    check(prbs.locked == model_locked(), $sformatf(
          "lock state %h in the cycle after the strobe, expected %h", prbs.locked, model_locked()));
    for (int link = 0; link < NumLinks; link++) begin
      model_pair(link, words[link], error_pulse[link], loss_pulse[link]);
    end
    pending_error = |error_pulse;
    pending_loss  = |loss_pulse;
    @(posedge clk);
    #1;
    locked_seen  = prbs.locked;
    locked_shown = model_locked();
    check(prbs.locked == model_locked(), $sformatf(
          "lock state %h after the cycle of the pair, expected %h", prbs.locked, model_locked()));

    // a clear in the crossing of an increment wins
    for (int link = 0; link < NumLinks; link++) begin
      if (clear_all || clear_errors[link]) model[link].errors = 0;
      if (clear_all || clear_losses[link]) model[link].losses = 0;
    end
    for (int index = 2; index < cycles; index++) begin
      prbs.error_clear <= '0;
      prbs.lock_loss_clear <= '0;
      @(negedge clk);
      check(!prbs_error && !prbs_lock_loss, "monitor pulse in the third cycle");
      check_state("third", model_locked());
      @(posedge clk);
    end
    clean_crossing();
  endtask

  task automatic run(int count);
    repeat (count) run_crossing();
  endtask

  task automatic set_enable(logic [NumLinks-1:0] enable);
    cfg.prbs_enable <= enable;
    for (int link = 0; link < NumLinks; link++) model[link].enabled = enable[link];
  endtask

  // a single flipped bit at stream position s is mispredicted at s, s + 28 and s + 31
  function automatic int pairs_hit(int bit_index);
    int position;
    int first;
    int count;
    int seen[$];
    position = StubW - 1 - bit_index;
    count = 0;
    for (int k = 0; k < 3; k++) begin
      int offset;
      offset = (k == 0) ? 0 : (k == 1) ? PrbsTap : PrbsOrder;
      first  = (position + offset) / StubW;
      if (!(first inside {seen})) begin
        seen.push_back(first);
        count++;
      end
    end
    return count;
  endfunction

  logic prbs_error_q;
  logic prbs_lock_loss_q;

  // counter preload for the saturation case, held for one cycle with no crossing strobe
  event preload;

  for (genvar link = 0; link < NumLinks; link++) begin : gen_preload
    always @(preload) begin
      force dut.gen_prbs[link].u_check.error_count_q = CounterW'(CounterMax - 30);
      force dut.gen_prbs[link].u_check.lock_loss_count_q = CounterW'(CounterMax - 5);
      @(negedge clk);
      release dut.gen_prbs[link].u_check.error_count_q;
      release dut.gen_prbs[link].u_check.lock_loss_count_q;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      check(!(prbs_error && prbs_error_q) && !(prbs_lock_loss && prbs_lock_loss_q),
            "monitor pulse longer than one cycle");
    end
    prbs_error_q = prbs_error;
    prbs_lock_loss_q = prbs_lock_loss;
  end

  initial begin
    rst_n = 1'b0;
    timing.xing = 1'b0;
    timing.phase = 1'b0;
    timing.l1a = 1'b0;
    timing.test_pulse = 1'b0;
    cfg.pattern_enable = '0;
    cfg.pattern_start = 1'b0;
    cfg.pattern_stop = 1'b0;
    cfg.pattern_last = '0;
    cfg.pattern_loop = 1'b0;
    cfg.pattern_on_test_pulse = 1'b0;
    cfg.prbs_enable = '0;
    cfg.clear_counters = 1'b0;
    cfg.spy_arm = 1'b0;
    cfg.spy_trigger = 1'b0;
    cfg.spy_link = '0;
    cfg.spy_source = SpyOnCommand;
    cfg.spy_pretrigger = '0;
    rx.word = '0;
    prbs.error_clear = '0;
    prbs.lock_loss_clear = '0;
    spy.req = 1'b0;
    spy.addr = '0;
    access.req = 1'b0;
    access.we = 1'b0;
    access.link = '0;
    access.addr = '0;
    access.wdata = '0;
    aligned.row = '0;
    aligned.strobe = 1'b0;
    aligned.bx = '0;
    aligned.discontinuity = 1'b0;
    aligned.out_of_sync = '0;
    for (int link = 0; link < NumLinks; link++) begin
      model_reset(link);
      seed_link(link, link);
    end
    read_phase = '0;
    word_row = '0;
    locked_seen = '0;
    locked_shown = '0;
    pending_error = 1'b0;
    pending_loss = 1'b0;
    clean_crossing();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run(3);

    // every pairing phase, offsets 0 to 15 and then 16 to 31, at either read phase
    for (int pass = 0; pass < 4; pass++) begin
      for (int link = 0; link < NumLinks; link++) seed_link(link, link + NumLinks * (pass % 2));
      read_phase = (pass < 2) ? 16'h5555 : 16'hAAAA;
      set_enable('1);
      run(40);
      for (int link = 0; link < NumLinks; link++) begin
        check(model[link].locked, $sformatf(
              "link %0d at offset %0d never locked", link, link + NumLinks * (pass % 2)));
      end

      // single bit errors, isolated, at every bit of the pair on some link
      for (int trial = 0; trial < 64; trial++) begin
        int link;
        int bit_index;
        int errors_before;
        link = $urandom_range(NumLinks - 1);
        bit_index = trial % StubW;
        errors_before = model[link].errors;
        fault[link] = FlipBits;
        flip_mask[link] = stub_t'(1) << bit_index;
        run(3);
        check(model[link].locked && model[link].errors - errors_before == pairs_hit(bit_index),
              $sformatf(
              "single error at bit %0d of link %0d: %0d errored pairs, expected %0d",
              bit_index,
              link,
              model[link].errors - errors_before,
              pairs_hit(
                  bit_index
              )
              ));
        run(1);
      end

      // a burst that loses lock, then relock
      for (int link = 0; link < NumLinks; link += 3) begin
        for (int step = 0; step < 5; step++) begin
          fault[link] = FlipBits;
          flip_mask[link] = $urandom();
          run_crossing();
        end
      end
      run(20);

      // a missing pair (slip), a restart, a non-normal status and a parity error
      for (int kind = Missing; kind <= BadParity; kind++) begin
        for (int link = 0; link < NumLinks; link++) begin
          if ($urandom_range(1)) fault[link] = fault_e'(kind);
        end
        run_crossing();
        run(20);
      end

      // leaving PRBS mode unlocks without a lock loss
      set_enable('0);
      run(3);
      for (int link = 0; link < NumLinks; link++) begin
        check(!prbs.locked[link], "checker still locked after PRBS mode was left");
      end
    end

    // The first pair checked is the one delivered in the crossing S of the enable, so a lock takes
    // exactly the pairs of S to S + 16. Links 0 to 7 get a wrong pair in S - 1, which is not
    // checked, and links 8 to 15 a wrong pair in S, which leaves the pair of S + 1 mispredicted.
    for (int phase = 0; phase < 2; phase++) begin
      read_phase = phase ? '1 : '0;
      set_enable('0);
      run(3);
      for (int link = 0; link < 8; link++) begin
        fault[link] = FlipBits;
        flip_mask[link] = stub_t'(1);
      end
      run_crossing();
      set_enable('1);
      for (int link = 8; link < NumLinks; link++) begin
        fault[link] = FlipBits;
        flip_mask[link] = stub_t'(1);
      end
      run(PrbsLockPairs);
      check(locked_seen == '0, "locked before the pair of S + 16");
      run_crossing();
      check(locked_seen == 16'h00FF, $sformatf(
            "lock state %h with the pair of S + 16, expected 00ff", locked_seen));
      run_crossing();
      check(locked_seen == '1, $sformatf(
            "lock state %h with the pair of S + 17, expected ffff", locked_seen));

      // The last pair checked is the one delivered in S - 1 for a clear taking effect in S. Links
      // 0 to 7 get an errored pair in S - 1, counted, and links 8 to 15 one in S, not counted.
      run(4);
      clear_all = 1'b1;
      run_crossing();
      for (int link = 0; link < 8; link++) fault[link] = BadStatus;
      run_crossing();
      for (int link = 8; link < NumLinks; link++) fault[link] = BadStatus;
      set_enable('0);
      run_crossing();
      check(locked_seen == '0, "checker locked in the crossing of its clear");
      run_crossing();
      for (int link = 0; link < NumLinks; link++) begin
        check(prbs.error_count[link] == CounterW'(link < 8) && prbs.lock_loss_count[link] == '0,
              $sformatf(
              "link %0d counters %0d/%0d around the clear of PRBS_ENABLE, expected %0d/0",
              link,
              prbs.error_count[link],
              prbs.lock_loss_count[link],
              link < 8
              ));
      end
    end

    // random faults on every link, at random read phases, with stretched crossings
    read_phase = 16'($urandom());
    set_enable('1);
    for (int step = 0; step < 20000; step++) begin
      for (int link = 0; link < NumLinks; link++) begin
        int choice;
        choice = $urandom_range(999);
        if (choice < 15) begin
          fault[link] = FlipBits;
          flip_mask[link] = stub_t'(1) << $urandom_range(StubW - 1);
        end else if (choice < 20) begin
          fault[link] = FlipBits;
          flip_mask[link] = $urandom();
        end else if (choice < 23) begin
          fault[link] = fault_e'($urandom_range(Missing, BadParity));
        end
      end
      if ($urandom_range(499) == 0) clear_errors = 16'($urandom());
      if ($urandom_range(499) == 0) clear_losses = 16'($urandom());
      if ($urandom_range(2999) == 0) clear_all = 1'b1;
      if ($urandom_range(1999) == 0) begin
        logic [NumLinks-1:0] enable;
        enable = 16'($urandom()) | 16'h00FF;
        set_enable(enable);
        read_phase = 16'($urandom());
      end
      run_crossing(($urandom_range(29) == 0) ? 3 : 2);
    end

    // a clear in the crossing of an increment wins
    set_enable('1);
    run(40);
    for (int link = 0; link < NumLinks; link++) begin
      fault[link] = Missing;
    end
    clear_errors = 16'h00FF;
    clear_losses = 16'h0F0F;
    run_crossing();
    for (int link = 0; link < 8; link++) check(model[link].errors == 0, "error clear lost");
    run(40);

    // saturation: counters preloaded close to the top, then lock losses on every link
    ->preload;
    @(negedge clk);
    @(posedge clk);
    for (int link = 0; link < NumLinks; link++) begin
      model[link].errors = CounterMax - 30;
      model[link].losses = CounterMax - 5;
    end
    for (int cycle = 0; cycle < 12; cycle++) begin
      run(PrbsLockPairs + 2);
      for (int step = 0; step < PrbsLossPairs; step++) begin
        for (int link = 0; link < NumLinks; link++) fault[link] = Missing;
        run_crossing();
      end
    end
    for (int link = 0; link < NumLinks; link++) begin
      check(model[link].errors == CounterMax && model[link].losses == CounterMax, $sformatf(
            "link %0d counters did not saturate", link));
    end
    clear_all = 1'b1;
    run(20);

    // core reset in mid-run clears lock and counters
    run(10);
    rst_n <= 1'b0;
    locked_shown  = '0;
    pending_error = 1'b0;
    pending_loss  = 1'b0;
    repeat (3) @(posedge clk);
    for (int link = 0; link < NumLinks; link++) begin
      check(!prbs.locked[link] && prbs.error_count[link] == 0 && prbs.lock_loss_count[link] == 0,
            "checker state after reset");
      model_reset(link);
    end
    set_enable('0);
    rst_n <= 1'b1;
    run(2);
    set_enable('1);
    run(40);

    $display("%0d crossings", crossing);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_prbs failed");
    $finish;
  end

endmodule
