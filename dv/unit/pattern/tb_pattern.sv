module tb_pattern;
  import sey_pkg::*;

  localparam int WatchdogCycles = 400000;
  localparam int TileW = 64;
  localparam int Words = 32;
  localparam int None = -1;

  logic clk;
  logic rst_n;
  logic ecc_single;
  logic ecc_double;
  logic playing;
  logic seu;
  logic spy_ecc_single;
  logic spy_ecc_double;
  logic prbs_error;
  logic prbs_lock_loss;

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_rx_if rx ();
  // the aligner's own words, and its output row as the testbench's aligner registers it
  sey_aligned_if aligned ();
  sey_aligned_if injected ();
  sey_inject_if inject ();
  sey_pattern_access_if access ();
  sey_prbs_if prbs ();
  sey_spy_if spy ();

  sey_pattern dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .timing          (timing),
      .cfg             (cfg),
      .rx              (rx),
      .aligned_in      (injected),
      .inject          (inject),
      .access          (access),
      .prbs            (prbs),
      .spy             (spy),
      .ecc_single_o    (ecc_single),
      .ecc_double_o    (ecc_double),
      .spy_ecc_single_o(spy_ecc_single),
      .spy_ecc_double_o(spy_ecc_double),
      .prbs_error_o    (prbs_error),
      .prbs_lock_loss_o(prbs_lock_loss),
      .playing_o       (playing),
      .seu_o           (seu)
  );

  // aligner output stage: the pattern word replaces the link word in the row register, and the row
  // goes out at the next phase 0
  aligned_row_t out_row_q;
  logic [BxW-1:0] out_bx_q;
  logic out_discontinuity_q;

  always @(posedge clk) begin
    if (aligned.strobe) begin
      for (int link = 0; link < NumLinks; link++) begin
        out_row_q[link] <= inject.replace[link] ? inject.row[link] : aligned.row[link];
      end
      out_bx_q <= aligned.bx;
      out_discontinuity_q <= aligned.discontinuity;
    end
  end

  assign injected.row = out_row_q;
  assign injected.strobe = row_waiting && timing.xing;
  assign injected.bx = out_bx_q;
  assign injected.discontinuity = out_discontinuity_q;
  assign injected.out_of_sync = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // stored word history: playback of row r sees the newest entry with from_row <= r, an access
  // served in cycle t the newest entry stamped at or before t
  typedef struct {
    int    from_row;
    int    stamp;
    stub_t value;
    logic [PatternWordW-1:0] flips;
  } entry_t;

  typedef struct {
    logic                    we;
    logic [LinkIdxW-1:0]     link;
    logic [PatternAddrW-1:0] addr;
    stub_t                   data;
  } request_t;

  entry_t history[NumLinks][PatternDepth][$];
  request_t requests[$];

  int passed;
  int failed;
  int cycle;
  int crossing;
  int rows_checked;
  int rows_replaced;
  int reads_checked;
  int meetings;
  int expected_single;
  int expected_double;
  int seen_single;
  int seen_double;
  logic reset_q;
  logic row_waiting;
  aligned_row_t inject_row_xing;
  logic [NumLinks-1:0] inject_replace_xing;

  bit start_event[int];
  bit stop_event[int];
  bit reset_in[int];
  int address_of[int];
  int last_at[int];
  bit loop_at[int];
  logic [NumLinks-1:0] enable_at[int];
  aligned_row_t in_row[int];
  int strobed[$];
  logic [BxW-1:0] in_bx[int];
  logic in_discontinuity[int];

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    crossing = 0;
    rows_checked = 0;
    rows_replaced = 0;
    reads_checked = 0;
    meetings = 0;
    expected_single = 0;
    expected_double = 0;
    seen_single = 0;
    seen_double = 0;
    reset_q = 1'b1;
  end

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d crossing %0d: %s", cycle, crossing, message);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_q <= rst_n;
    row_waiting <= rst_n && (aligned.strobe || (row_waiting && !timing.xing));
    if (cycle > WatchdogCycles) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // reference decode of a stored word: corrected, single, double
  function automatic void lookup_row(int link, int address, int row, output stub_t value,
                                     output int errors);
    int best;
    best = None;
    foreach (history[link][address][index]) begin
      if (history[link][address][index].from_row <= row) begin
        if (best == None || history[link][address][index].from_row >
            history[link][address][best].from_row || (history[link][address][index].from_row ==
            history[link][address][best].from_row && history[link][address][index].stamp >
            history[link][address][best].stamp)) begin
          best = index;
        end
      end
    end
    if (best == None) $fatal(1, "link %0d word %0d played before it was written", link, address);
    errors = $countones(history[link][address][best].flips);
    value  = history[link][address][best].value;
    if (errors >= 2) value ^= history[link][address][best].flips[StubW-1:0];
  endfunction

  function automatic int newest(int link, int address, int stamp);
    int best;
    best = None;
    foreach (history[link][address][index]) begin
      if (history[link][address][index].stamp <= stamp && (best == None ||
          history[link][address][index].stamp > history[link][address][best].stamp)) begin
        best = index;
      end
    end
    return best;
  endfunction

  // flip bits of a stored word; only while no access is in flight
  task automatic upset(int link, int address, int count);
    int used[$];
    int best;
    entry_t entry;
    // an idle cycle appended to the crossing just run
    timing.xing <= 1'b0;
    aligned.strobe <= 1'b0;
    cfg.pattern_start <= 1'b0;
    cfg.pattern_stop <= 1'b0;
    timing.test_pulse <= 1'b0;
    @(negedge clk);
    while (used.size() < count) begin
      int bit_index;
      bit_index = $urandom_range(PatternWordW - 1);
      if (!(bit_index inside {used})) used.push_back(bit_index);
    end
    best = newest(link, address, cycle);
    entry = history[link][address][best];
    entry.from_row = crossing + 2;
    entry.stamp = cycle;
    foreach (used[index]) begin
      int position;
      position = link * PatternWordW + used[index];
      entry.flips[used[index]] ^= 1'b1;
      case (position / TileW)
        0: dut.u_ram.gen_tile[0].gen_macro.u_macro.flip_bit(address, position % TileW);
        1: dut.u_ram.gen_tile[1].gen_macro.u_macro.flip_bit(address, position % TileW);
        2: dut.u_ram.gen_tile[2].gen_macro.u_macro.flip_bit(address, position % TileW);
        3: dut.u_ram.gen_tile[3].gen_macro.u_macro.flip_bit(address, position % TileW);
        4: dut.u_ram.gen_tile[4].gen_macro.u_macro.flip_bit(address, position % TileW);
        5: dut.u_ram.gen_tile[5].gen_macro.u_macro.flip_bit(address, position % TileW);
        6: dut.u_ram.gen_tile[6].gen_macro.u_macro.flip_bit(address, position % TileW);
        7: dut.u_ram.gen_tile[7].gen_macro.u_macro.flip_bit(address, position % TileW);
        8: dut.u_ram.gen_tile[8].gen_macro.u_macro.flip_bit(address, position % TileW);
        9: dut.u_ram.gen_tile[9].gen_macro.u_macro.flip_bit(address, position % TileW);
        default: $fatal(1, "no tile for bit %0d", position);
      endcase
    end
    history[link][address].push_back(entry);
    @(posedge clk);
  endtask

  // model and checks, sampled in the middle of every cycle
  always @(negedge clk) begin
    if (!rst_n) begin
      reset_in[crossing] = 1'b1;
      strobed.delete();
      if (!reset_q) begin
        check(inject.replace == '0 && !access.ack && !playing && !ecc_single && !ecc_double,
              "outputs active in reset");
      end
    end else begin
      check(!spy_ecc_single && !spy_ecc_double && !prbs_error && !prbs_lock_loss,
            "spy or PRBS event with both idle");
      seen_single += int'(ecc_single);
      seen_double += int'(ecc_double);
      if (cfg.pattern_start || (cfg.pattern_on_test_pulse && timing.test_pulse)) begin
        start_event[crossing] = 1'b1;
      end
      if (cfg.pattern_stop) stop_event[crossing] = 1'b1;

      // the row of crossing k + 1 is decided by the events up to crossing k - 1
      if (aligned.strobe) begin
        enable_at[crossing] = cfg.pattern_enable;
        in_row[crossing] = aligned.row;
        in_bx[crossing] = aligned.bx;
        in_discontinuity[crossing] = aligned.discontinuity;
        strobed.push_back(crossing);
      end
      if (timing.xing) begin
        int next;
        last_at[crossing] = int'(cfg.pattern_last);
        loop_at[crossing] = cfg.pattern_loop;
        if (!address_of.exists(crossing)) address_of[crossing] = None;
        next = None;
        if (reset_in.exists(crossing - 1) || reset_in.exists(crossing)) begin
          next = None;
        end else if (stop_event.exists(crossing - 1)) begin
          next = None;
        end else if (start_event.exists(crossing - 1)) begin
          next = 0;
        end else if (address_of[crossing] != None) begin
          if (address_of[crossing] >= last_at[crossing-1]) begin
            next = loop_at[crossing-1] ? 0 : None;
          end else begin
            next = address_of[crossing] + 1;
          end
        end
        address_of[crossing+1] = next;
        check(playing == (next != None), "playing status wrong");
      end

      // the pattern row holds through the aligner's row register
      if (aligned.strobe) begin
        check(inject.row == inject_row_xing && inject.replace == inject_replace_xing,
              "pattern row changed between the crossing strobe and the row register");
      end
      if (timing.xing) begin
        inject_row_xing = inject.row;
        inject_replace_xing = inject.replace;
      end
      if (injected.strobe) begin
        aligned_row_t expected;
        bit single;
        bit double;
        int row;
        check(strobed.size() > 0, "output strobe without an input row");
        row = strobed.pop_front();
        expected = in_row[row];
        single = 1'b0;
        double = 1'b0;
        if (address_of[row] != None) begin
          rows_replaced++;
          for (int link = 0; link < NumLinks; link++) begin
            if (enable_at[row][link]) begin
              stub_t value;
              int errors;
              lookup_row(link, address_of[row], row, value, errors);
              expected[link].stub = value;
              expected[link].status = errors >= 2 ? StatusErrored :
                  value[StubValidBit] ? StatusValid : StatusEmpty;
              single |= errors == 1;
              double |= errors >= 2;
            end
          end
        end
        expected_single += int'(single);
        expected_double += int'(double);
        check(injected.row == expected, $sformatf(
              "row of crossing %0d (address %0d) wrong", row, address_of[row]));
        check(injected.bx == in_bx[row] && injected.discontinuity == in_discontinuity[row],
              "crossing counter or discontinuity not forwarded");
        rows_checked++;
      end

      // access completions
      if (access.ack) begin
        if (access.we) begin
          entry_t entry;
          entry.from_row = crossing + 1;
          entry.stamp = cycle - 2;
          entry.value = access.wdata;
          entry.flips = '0;
          history[access.link][access.addr].push_back(entry);
          if (address_of.exists(crossing) && address_of[crossing] == int'(access.addr)) begin
            meetings++;
          end
        end else begin
          int best;
          stub_t value;
          int errors;
          best = newest(int'(access.link), int'(access.addr), cycle - 2);
          if (best == None) $fatal(1, "read of a word never written");
          value  = history[access.link][access.addr][best].value;
          errors = $countones(history[access.link][access.addr][best].flips);
          if (errors >= 2) value ^= history[access.link][access.addr][best].flips[StubW-1:0];
          check(access.rdata == value && access.rdata_error == (errors >= 2), $sformatf(
                "read of link %0d word %0d gave %h/%0b, expected %h/%0b",
                access.link,
                access.addr,
                access.rdata,
                access.rdata_error,
                value,
                errors >= 2
                ));
          expected_single += int'(errors == 1);
          expected_double += int'(errors >= 2);
          reads_checked++;
        end
      end
    end
  end

  // access master: request held until its acknowledge
  initial begin
    access.req = 1'b0;
    access.we = 1'b0;
    access.link = '0;
    access.addr = '0;
    access.wdata = '0;
    forever begin
      @(posedge clk);
      if (requests.size() > 0 && rst_n && !access.req) begin
        request_t request;
        request = requests.pop_front();
        access.req <= 1'b1;
        access.we <= request.we;
        access.link <= request.link;
        access.addr <= request.addr;
        access.wdata <= request.data;
        do @(posedge clk); while (!access.ack);
        access.req <= 1'b0;
        access.we <= $urandom_range(1);
        access.wdata <= $urandom();
      end
    end
  end

  task automatic write_word(int link, int address, stub_t data);
    request_t request;
    request.we   = 1'b1;
    request.link = LinkIdxW'(link);
    request.addr = PatternAddrW'(address);
    request.data = data;
    requests.push_back(request);
  endtask

  task automatic read_word(int link, int address);
    request_t request;
    request.we   = 1'b0;
    request.link = LinkIdxW'(link);
    request.addr = PatternAddrW'(address);
    request.data = '0;
    requests.push_back(request);
  endtask

  function automatic stub_t random_stub();
    stub_t stub;
    stub = $urandom();
    stub[StubValidBit] = $urandom_range(3) != 0;
    return stub;
  endfunction

  // one crossing; start, stop and test pulse land in the given cycle of it (-1 none)
  task automatic run_crossing(int start_at = -1, int stop_at = -1, int pulse_at = -1,
                              int cycles = 2);
    aligned_row_t row;
    for (int link = 0; link < NumLinks; link++) begin
      row[link].status = status_e'($urandom_range(3));
      row[link].stub   = (row[link].status == StatusMasked) ? '0 : $urandom();
    end
    crossing++;
    for (int index = 0; index < cycles; index++) begin
      timing.xing <= index == 0;
      aligned.strobe <= index == 1;
      if (index == 1) begin
        aligned.row <= row;
        aligned.bx <= BxW'(crossing);
        aligned.discontinuity <= $urandom_range(15) == 0;
      end
      cfg.pattern_start <= index == start_at;
      cfg.pattern_stop  <= index == stop_at;
      timing.test_pulse <= index == pulse_at;
      @(posedge clk);
    end
  endtask

  task automatic run(int count);
    repeat (count) run_crossing(-1, -1, -1, ($urandom_range(29) == 0) ? 3 : 2);
  endtask

  task automatic drain();
    while (requests.size() > 0 || access.req) run_crossing();
    run(3);
  endtask

  task automatic start_playback(int last, bit loop, int at = 0);
    cfg.pattern_last <= 8'(last);
    cfg.pattern_loop <= loop;
    run(1);
    run_crossing(at);
  endtask

  task automatic check_events(string phase);
    check(seen_single == expected_single && seen_double == expected_double, $sformatf(
          "%s: memory events %0d/%0d, expected %0d/%0d",
          phase,
          seen_single,
          seen_double,
          expected_single,
          expected_double
          ));
  endtask

  initial begin
    rst_n = 1'b0;
    timing.xing = 1'b0;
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
    timing.phase = 1'b0;
    timing.l1a = 1'b0;
    rx.word = '0;
    prbs.error_clear = '0;
    prbs.lock_loss_clear = '0;
    spy.req = 1'b0;
    spy.addr = '0;
    aligned.row = '0;
    aligned.strobe = 1'b0;
    aligned.bx = '0;
    aligned.discontinuity = 1'b0;
    run(3);
    rst_n <= 1'b1;

    // load and read back, pass-through meanwhile
    for (int address = 0; address < Words; address++) begin
      for (int link = 0; link < NumLinks; link++) write_word(link, address, random_stub());
    end
    for (int trial = 0; trial < 64; trial++) begin
      read_word($urandom_range(NumLinks - 1), $urandom_range(Words - 1));
    end
    drain();
    check_events("load");

    // one-shot playback
    cfg.pattern_enable <= 16'hA5C3;
    start_playback(7, 1'b0, 0);
    run(14);
    start_playback(4, 1'b0, 1);
    run(10);
    start_playback(0, 1'b0, 1);
    run(6);
    check(rows_replaced == 8 + 5 + 1, "one-shot playback lengths wrong");

    // looped playback, stopped in either phase
    start_playback(5, 1'b1, 0);
    run(30);
    run_crossing(-1, 0);
    run(5);
    start_playback(Words - 1, 1'b1, 1);
    run(80);
    run_crossing(-1, 1);
    run(5);

    // start while playing restarts at address 0, start and stop together stop
    start_playback(Words - 1, 1'b1, 0);
    run(10);
    run_crossing(1);
    run(10);
    run_crossing(0, 0);
    run(5);

    // start by test pulse only when enabled
    cfg.pattern_enable <= 16'hFFFF;
    cfg.pattern_last   <= 8'd9;
    cfg.pattern_loop   <= 1'b0;
    run(2);
    run_crossing(-1, -1, 0);
    run(14);
    cfg.pattern_on_test_pulse <= 1'b1;
    run(2);
    run_crossing(-1, -1, 1);
    run(14);
    run_crossing(-1, -1, 0);
    run(14);
    run_crossing(-1, -1, 0, 3);
    run(14);

    // a stop and a start in one crossing, in either order and in any of its cycles, stop playback
    run_crossing(-1, 0, 1);
    run(4);
    run_crossing(-1, -1, 1);
    run(4);
    run_crossing(-1, 0, 1);
    run(4);
    run_crossing(1, 0);
    run(4);
    run_crossing(-1, -1, 1);
    run(4);
    run_crossing(-1, 1, 0);
    run(4);
    run_crossing(0, 1);
    run(4);
    run_crossing(-1, 0, 2, 3);
    run(4);
    run_crossing(2, 1, -1, 3);
    run(4);
    run_crossing(-1, -1, 1);
    run(4);
    run_crossing(-1, 2, 1, 3);
    run(4);

    // a stop holds off a start in its own crossing only
    run_crossing(-1, 1);
    run_crossing(-1, -1, 1);
    run(4);
    run_crossing(-1, 2, -1, 3);
    run_crossing(0);
    run(14);
    cfg.pattern_on_test_pulse <= 1'b0;
    check_events("playback");

    // accesses meeting playback on the same words
    cfg.pattern_enable <= 16'h3C3C;
    start_playback(3, 1'b1, 0);
    for (int trial = 0; trial < 300; trial++) begin
      if ($urandom_range(1))
        write_word($urandom_range(NumLinks - 1), $urandom_range(3), random_stub());
      else read_word($urandom_range(NumLinks - 1), $urandom_range(3));
      run($urandom_range(1, 3));
    end
    drain();
    run_crossing(-1, 0);
    run(4);
    check_events("access during playback");

    // double and single errors, played and read back
    // each word takes at most two flips, which SECDED still classifies
    begin
      bit upset_word[int];
      for (int trial = 0; trial < 80; trial++) begin
        int link;
        int address;
        do begin
          link = $urandom_range(NumLinks - 1);
          address = $urandom_range(7);
        end while (upset_word.exists(
            link * PatternDepth + address
        ));
        upset_word[link*PatternDepth+address] = 1'b1;
        upset(link, address, 1 + trial % 2);
      end
    end
    cfg.pattern_enable <= 16'hFFFF;
    start_playback(7, 1'b1, 1);
    run(40);
    for (int link = 0; link < NumLinks; link++) begin
      for (int address = 0; address < 8; address++) read_word(link, address);
    end
    drain();
    run_crossing(-1, 1);
    run(4);
    check_events("upsets");

    // rewriting clears them
    for (int link = 0; link < NumLinks; link++) begin
      for (int address = 0; address < 8; address++) write_word(link, address, random_stub());
    end
    drain();
    start_playback(7, 1'b0, 0);
    run(12);
    check_events("rewrite");

    // upset of one copy of the playback state
    start_playback(Words - 1, 1'b1, 1);
    run(5);
    begin
      int seu_cycles;
      logic [PatternAddrW+2:0] state;
      seu_cycles = 0;
      state = ~dut.playback;
      force dut.u_playback.copy_q[1] = state;
      run_crossing();
      seu_cycles += int'(seu);
      release dut.u_playback.copy_q[1];
      run(2);
      check(seu_cycles > 0, "voter mismatch not reported");
      check(!seu, "voter mismatch persists");
    end
    run(10);
    run_crossing(-1, 0);
    run(4);

    // core reset in mid-playback, with an access in the first cycle after it
    start_playback(Words - 1, 1'b1, 0);
    run(6);
    rst_n <= 1'b0;
    run(4);
    rst_n <= 1'b1;
    write_word(5, 3, random_stub());
    read_word(5, 3);
    run(10);
    start_playback(Words - 1, 1'b1, 1);
    run(20);
    drain();

    // random traffic
    for (int trial = 0; trial < 6000; trial++) begin
      int choice;
      choice = $urandom_range(99);
      if (choice < 3) begin
        run_crossing($urandom_range(1));
      end else if (choice < 5) begin
        run_crossing(-1, $urandom_range(1));
      end else if (choice < 7) begin
        run_crossing(-1, -1, $urandom_range(2), 3);
      end else if (choice < 8) begin
        if ($urandom_range(1)) run_crossing(-1, $urandom_range(2), $urandom_range(2), 3);
        else run_crossing($urandom_range(1), $urandom_range(1), $urandom_range(1));
      end else if (choice < 10) begin
        cfg.pattern_enable <= 16'($urandom());
        cfg.pattern_on_test_pulse <= $urandom_range(1);
        run(1);
      end else if (choice < 11 && !playing) begin
        cfg.pattern_last <= 8'($urandom_range(Words - 1));
        cfg.pattern_loop <= $urandom_range(1);
        run_crossing(-1, 1);
      end else begin
        if (requests.size() < 2) begin
          if ($urandom_range(1))
            write_word($urandom_range(NumLinks - 1), $urandom_range(Words - 1), random_stub());
          else read_word($urandom_range(NumLinks - 1), $urandom_range(Words - 1));
        end
        run(1);
      end
    end
    drain();
    check_events("random");

    check(rows_replaced > 2000 && reads_checked > 500, "too little playback or read-back");
    check(meetings > 20, "too few writes met playback on the same word");
    $display("rows %0d, replaced %0d, reads %0d, same-word meetings %0d, memory events %0d/%0d",
             rows_checked, rows_replaced, reads_checked, meetings, seen_single, seen_double);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_pattern failed");
    $finish;
  end

endmodule
