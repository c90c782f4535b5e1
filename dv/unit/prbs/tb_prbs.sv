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

  // one crossing of two cycles: the pair is delivered in the strobe cycle and held
  task automatic run_crossing();
    rx_stub_t words[NumLinks];
    rx_stub_t [NumLinks-1:0] next_row;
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
      next_row[link] = words[link];
    end
    // one write of the whole row, because with --coverage-line Verilator 5.052 drops a nonblocking
    // write to one element of the interface's packed row made in this task.
    rx.word <= next_row;
    timing.xing <= 1'b1;
    timing.phase <= 1'b0;
    prbs.error_clear <= clear_errors;
    prbs.lock_loss_clear <= clear_losses;
    cfg.clear_counters <= clear_all;
    @(posedge clk);
    crossing++;

    // reference at the strobe edge; a clear in the strobe cycle wins over the count
    for (int link = 0; link < NumLinks; link++) begin
      model_pair(link, words[link], error_pulse[link], loss_pulse[link]);
      if (clear_all || clear_errors[link]) model[link].errors = 0;
      if (clear_all || clear_losses[link]) model[link].losses = 0;
    end
    timing.xing <= 1'b0;
    timing.phase <= 1'b1;
    prbs.error_clear <= '0;
    prbs.lock_loss_clear <= '0;
    cfg.clear_counters <= 1'b0;
    @(negedge clk);
    check(prbs_error == |error_pulse && prbs_lock_loss == |loss_pulse, $sformatf(
          "monitor pulses %b/%b, expected %b/%b",
          prbs_error,
          prbs_lock_loss,
          |error_pulse,
          |loss_pulse
          ));
    for (int link = 0; link < NumLinks; link++) begin
      check(prbs.locked[link] == model[link].locked, $sformatf(
            "link %0d locked %b, expected %b", link, prbs.locked[link], model[link].locked));
      check(
          int'(prbs.error_count[link]) == model[link].errors && int'(prbs.lock_loss_count[link])
            == model[link].losses,
          $sformatf(
          "link %0d counters %0d/%0d, expected %0d/%0d",
          link,
          prbs.error_count[link],
          prbs.lock_loss_count[link],
          model[link].errors,
          model[link].losses
          ));
    end
    @(posedge clk);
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
    clean_crossing();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    run(3);

    // every pairing phase: offsets 0 to 15, then 16 to 31
    for (int pass = 0; pass < 2; pass++) begin
      for (int link = 0; link < NumLinks; link++) seed_link(link, link + NumLinks * pass);
      set_enable('1);
      run(40);
      for (int link = 0; link < NumLinks; link++) begin
        check(model[link].locked, $sformatf(
              "link %0d at offset %0d never locked", link, link + NumLinks * pass));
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

    // random faults on every link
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
      end
      run_crossing();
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
