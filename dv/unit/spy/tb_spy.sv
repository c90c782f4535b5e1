module tb_spy;
  import sey_pkg::*;

  localparam int Words = SpyDepth;
  localparam int Last = SpyDepth - 1;

  // the pattern unit on its own, with the check counters and the crossing count
  `include "tb_pattern_unit.svh"

  // stimulus of every crossing, kept for the reference
  aligned_row_t row_of[int];
  logic [BxW-1:0] bx_of[int];
  logic [NumLinks-1:0] out_of_sync_of[int];
  bit command_in[int];
  bit accept_in[int];

  // reference spy, from the specification
  typedef enum int {
    Idle,
    Armed,
    Triggered,
    Done
  } state_e;

  typedef struct {
    state_e         state;
    int             first_row;
    int             link;
    spy_source_e    source;
    int             pretrigger;
    int             written;
    int             trigger_row;
    int             last_row;
    logic [BxW-1:0] trigger_bx;
    aligned_word_t  rows[$];
  } model_t;

  model_t model;
  aligned_word_t held[Words];
  logic [2:0] status_expected;
  logic [BxW-1:0] bx_expected;
  int triggers_taken[8];
  int early_ignored;
  int depths[4] = '{0, 1, 32, 63};
  logic reset_q;

  function automatic void model_reset();
    model.state = Idle;
    model.rows.delete();
    model.trigger_bx = '0;
    status_expected = '0;
    bx_expected = '0;
  endfunction

  function automatic bit is_hit(int row);
    aligned_row_t words;
    words = row_of[row];
    case (model.source)
      SpyOnCommand: return command_in.exists(row - 2);
      SpyOnAccept: return accept_in.exists(row - 2);
      SpyOnBc0: begin
        foreach (words[link]) begin
          if ((words[link].status inside {StatusValid, StatusEmpty}) &&
              words[link].stub[StubBc0Bit]) begin
            return 1'b1;
          end
        end
        return 1'b0;
      end
      SpyOnError: return words[model.link].status == StatusErrored;
      SpyOnOutOfSync: return out_of_sync_of[row][model.link];
      default: return 1'b0;
    endcase
  endfunction

  // crossing c: an arm of c, then the row of c - 1
  task automatic model_crossing(int c, bit arm, int link, spy_source_e source,
                                         int pretrigger);
    int row;
    row = c - 1;
    if (arm) begin
      model.state = Armed;
      model.first_row = c + 2;
      model.link = link;
      model.source = source;
      model.pretrigger = pretrigger;
      model.written = 0;
      model.trigger_bx = '0;
      model.rows.delete();
    end else if ((model.state == Armed || model.state == Triggered) && row >= model.first_row) begin
      model.rows.push_back(row_of[row][model.link]);
      if (model.rows.size() > Words) void'(model.rows.pop_front());
      if (model.state == Armed && is_hit(row)) begin
        if (model.written >= model.pretrigger) begin
          model.state = Triggered;
          model.trigger_row = row;
          model.last_row = row + Last - model.pretrigger;
          model.trigger_bx = bx_of[row];
          triggers_taken[model.source]++;
        end else begin
          early_ignored++;
        end
      end
      model.written++;
      if (model.state == Triggered && row == model.last_row) begin
        model.state = Done;
        foreach (model.rows[index]) held[index] = model.rows[index];
        check(model.rows.size() == Words, "reference holds fewer than 64 rows at done");
      end
    end
  endtask

  // reads: request held until the acknowledge, answered from the status in the serving cycle
  typedef struct {
    int            address;
    bit            ready;
    aligned_word_t word;
    int            flips;
    stub_t         flip_mask;
  } read_t;

  int read_queue[$];
  read_t pending;
  bit upset_all;
  int upset_bits;
  logic [EccWordW-1:0] upset_mask;
  int reads_ready;
  int reads_not_ready;
  int expected_single;
  int expected_double;
  int seen_single;
  int seen_double;

  initial begin
    spy.req  = 1'b0;
    spy.addr = '0;
    forever begin
      @(posedge clk);
      if (read_queue.size() > 0 && rst_n && !spy.req) begin
        int address;
        address = read_queue.pop_front();
        spy.req  <= 1'b1;
        spy.addr <= SpyAddrW'(address);
        @(negedge clk);
        pending.address = address;
        pending.ready = status_expected[2];
        pending.word = held[address];
        do @(posedge clk); while (!spy.ack);
        spy.req  <= 1'b0;
        spy.addr <= SpyAddrW'($urandom());
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      check(
          {spy.done, spy.triggered, spy.armed} == status_expected && spy.trigger_bx == bx_expected,
          $sformatf(
          "status %b bx %0d, expected %b bx %0d",
          {
            spy.done, spy.triggered, spy.armed
          },
          spy.trigger_bx,
          status_expected,
          bx_expected
          ));
      seen_single += int'(spy_ecc_single);
      seen_double += int'(spy_ecc_double);
      if (spy.ack) begin
        if (pending.ready) begin
          aligned_word_t expected;
          bit double;
          expected = pending.word;
          double   = upset_all && upset_bits == 2;
          if (double) expected ^= upset_mask[AlignedW-1:0];
          check(!spy.not_ready && spy.rdata == expected && spy.rdata_error == double, $sformatf(
                "read of word %0d gave %h/%b, expected %h/%b",
                pending.address,
                spy.rdata,
                spy.rdata_error,
                expected,
                double
                ));
          expected_single += int'(upset_all && upset_bits == 1);
          expected_double += int'(double);
          reads_ready++;
        end else begin
          check(spy.not_ready && spy.rdata == '0 && !spy.rdata_error,
                "read while not done was not answered as not ready");
          reads_not_ready++;
        end
      end
    end else if (reset_q) begin
      check({spy.done, spy.triggered, spy.armed} == '0 && !spy.ack, "spy active in reset");
    end
    reset_q = !rst_n;
  end

  // one crossing: row of the crossing before with the strobe, an accept in the second cycle, the
  // status taken over in the last cycle
  task automatic run_crossing(bit arm = 0, bit trigger = 0, bit accept = 0, int cycles = 2);
    aligned_row_t row;
    int link;
    spy_source_e source;
    int pretrigger;
    for (int index = 0; index < NumLinks; index++) begin
      row[index].status = status_e'($urandom_range(3));
      row[index].stub = (row[index].status == StatusMasked) ? '0 : $urandom();
      row[index].stub[StubBc0Bit] = $urandom_range(40) == 0;
    end
    crossing++;
    row_of[crossing] = row;
    bx_of[crossing] = BxW'($urandom());
    out_of_sync_of[crossing] = ($urandom_range(30) == 0) ? 16'($urandom()) : '0;
    if (trigger) command_in[crossing] = 1'b1;
    if (accept) accept_in[crossing] = 1'b1;
    link = int'(cfg.spy_link);
    source = cfg.spy_source;
    pretrigger = int'(cfg.spy_pretrigger);
    for (int index = 0; index < cycles; index++) begin
      timing.xing <= index == 0;
      timing.phase <= index == cycles - 1;
      timing.l1a <= index == 1 && accept;
      cfg.spy_arm <= index == 0 && arm;
      cfg.spy_trigger <= index == 0 && trigger;
      aligned.strobe <= index == 0 && rst_n;
      if (index == 0) begin
        aligned.row <= row_of[crossing-1];
        aligned.bx <= bx_of[crossing-1];
        aligned.out_of_sync <= out_of_sync_of[crossing-1];
      end
      @(posedge clk);
      if (index == cycles - 1 && rst_n) begin
        model_crossing(crossing, arm, link, source, pretrigger);
        status_expected = {model.state == Done, model.state == Triggered, model.state == Armed};
        bx_expected = model.trigger_bx;
      end
    end
  endtask

  task automatic run(int count);
    repeat (count) run_crossing(0, 0, 0, ($urandom_range(19) == 0) ? 3 : 2);
  endtask

  task automatic configure(int link, spy_source_e source, int pretrigger);
    cfg.spy_link <= LinkIdxW'(link);
    cfg.spy_source <= source;
    cfg.spy_pretrigger <= SpyAddrW'(pretrigger);
  endtask

  task automatic read_all();
    for (int address = 0; address < Words; address++) read_queue.push_back(address);
    while (read_queue.size() > 0 || spy.req) run(1);
    run(2);
  endtask

  task automatic wait_done(int limit);
    for (int step = 0; step < limit && status_expected != 3'b100; step++) run(1);
    check(status_expected == 3'b100, "capture did not finish");
  endtask

  // bits of every stored word, the same in all of them, so the test needs no address map
  task automatic upset_memory(int count);
    upset_mask = '0;
    while ($countones(upset_mask) < count) upset_mask[$urandom_range(EccWordW-1)] = 1'b1;
    for (int address = 0; address < Words; address++) begin
      for (int index = 0; index < EccWordW; index++) begin
        if (upset_mask[index]) begin
          dut.u_spy.u_ram.gen_tile[0].gen_macro.u_macro.flip_bit(address, index);
        end
      end
    end
    upset_all  = 1'b1;
    upset_bits = count;
  endtask

  task automatic capture(int link, spy_source_e source, int pretrigger, int lead, int limit);
    configure(link, source, pretrigger);
    run(1);
    run_crossing(1);
    for (int step = 0; step < lead; step++) begin
      run_crossing(0, 0, $urandom_range(15) == 0);
    end
    run_crossing(0, source == SpyOnCommand, source == SpyOnAccept);
    wait_done(limit);
    read_all();
  endtask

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
    upset_all = 1'b0;
    upset_bits = 0;
    reset_q = 1'b0;
    early_ignored = 0;
    reads_ready = 0;
    reads_not_ready = 0;
    expected_single = 0;
    expected_double = 0;
    seen_single = 0;
    seen_double = 0;
    foreach (triggers_taken[index]) triggers_taken[index] = 0;
    model_reset();
    for (int index = -4; index < 0; index++) begin
      row_of[index] = '0;
      bx_of[index] = '0;
      out_of_sync_of[index] = '0;
    end
    repeat (3) run_crossing();
    rst_n <= 1'b1;
    run(3);

    // idle spy: reads are not ready
    read_queue.push_back(5);
    read_queue.push_back(63);
    run(8);

    // each trigger source at each pre-trigger depth
    foreach (depths[index]) begin
      for (int source = SpyOnCommand; source <= SpyOnOutOfSync; source++) begin
        capture($urandom_range(NumLinks - 1), spy_source_e'(source), depths[index],
                depths[index] + 3, 2000);
      end
    end

    // a command trigger before the pre-trigger part is full is ignored, a later one is taken
    configure(7, SpyOnCommand, 32);
    run(1);
    run_crossing(1);
    run(5);
    run_crossing(0, 1);
    run(40);
    check(status_expected == 3'b001, "early trigger was taken");
    run_crossing(0, 1);
    wait_done(100);
    read_all();

    // an arm while armed and while triggered starts again; a read while capturing is not ready
    configure(3, SpyOnAccept, 10);
    run(1);
    run_crossing(1);
    run(20);
    read_queue.push_back(0);
    run(4);
    run_crossing(1);
    run(20);
    run_crossing(0, 0, 1);
    run(10);
    check(status_expected == 3'b010, "not triggered after the accept");
    read_queue.push_back(12);
    run(4);
    run_crossing(1);
    run(15);
    run_crossing(0, 0, 1);
    wait_done(100);
    read_all();

    // an arm and a trigger command in the same crossing, P = 0
    configure(9, SpyOnCommand, 0);
    run(1);
    run_crossing(1, 1);
    wait_done(100);
    read_all();

    // a double error in every stored word, then a single error
    upset_memory(2);
    read_all();
    upset_all = 1'b0;
    capture(2, SpyOnError, 20, 25, 200);
    upset_memory(1);
    read_all();
    upset_all = 1'b0;
    check(seen_single == expected_single && seen_double == expected_double, $sformatf(
          "memory events %0d/%0d, expected %0d/%0d",
          seen_single,
          seen_double,
          expected_single,
          expected_double
          ));

    // core reset during capture, and an arm in the first crossing after it
    configure(4, SpyOnBc0, 40);
    run(1);
    run_crossing(1);
    run(50);
    rst_n <= 1'b0;
    run(4);
    model_reset();
    rst_n <= 1'b1;
    run_crossing(1);
    wait_done(3000);
    read_all();

    // random arms, triggers, reads and stretched crossings
    for (int trial = 0; trial < 30000; trial++) begin
      int choice;
      choice = $urandom_range(999);
      if (choice < 4) begin
        configure($urandom_range(NumLinks - 1), spy_source_e'($urandom_range(7)), $urandom_range(
                  Last));
        run(1);
        run_crossing(1, $urandom_range(3) == 0);
      end else if (choice < 30) begin
        run_crossing(0, $urandom_range(1), $urandom_range(1));
      end else if (choice < 60 && read_queue.size() < 4) begin
        read_queue.push_back($urandom_range(Last));
        run(1);
      end else begin
        run(1);
      end
    end
    run(80);
    read_all();

    check(seen_single == expected_single && seen_double == expected_double,
          "memory events after random traffic");
    foreach (triggers_taken[index]) begin
      if (index <= SpyOnOutOfSync) begin
        check(triggers_taken[index] >= 4, $sformatf(
              "source %0d taken %0d times", index, triggers_taken[index]));
      end
    end
    check(early_ignored > 0, "no trigger came before the pre-trigger part was full");
    $display("triggers by source %p, early triggers ignored %0d, reads %0d done, %0d not ready",
             triggers_taken, early_ignored, reads_ready, reads_not_ready);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_spy failed");
    $finish;
  end

endmodule
