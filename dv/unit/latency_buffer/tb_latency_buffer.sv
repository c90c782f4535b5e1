module tb_latency_buffer;
  import sey_pkg::*;

  localparam int WatchdogCycles = 400000;
  localparam int TileW = 64;
  localparam int NoStream = 32'h7fff_ffff;

  logic clk;
  logic rst_n;
  logic ecc_single;
  logic ecc_double;
  logic seu;

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_aligned_if injected ();
  sey_row_if latency_row ();

  sey_latency_buffer dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .timing      (timing),
      .cfg         (cfg),
      .aligned     (injected),
      .row         (latency_row),
      .ecc_single_o(ecc_single),
      .ecc_double_o(ecc_double),
      .seu_o       (seu)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int passed;
  int failed;
  int cycle;
  int crossing;
  int stream_start;
  int rows_checked;
  int current_depth;
  bit running;
  int stale_checked;
  int singles_seen;
  int doubles_seen;
  int held_upsets;

  // model state, per crossing
  aligned_row_t rows[int];
  int depth_of[int];
  int start_after[int];
  int address_of[int];
  int flips[int][int][$];
  logic xing_q;
  logic reset_q;

  always @(posedge clk) reset_q <= rst_n;

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    crossing = -1;
    stream_start = NoStream;
    rows_checked = 0;
    stale_checked = 0;
    singles_seen = 0;
    doubles_seen = 0;
    held_upsets = 0;
    xing_q = 1'b0;
    reset_q = 1'b1;
  end

  function automatic int effective_depth(int depth);
    return depth < 8 ? 8 : depth;
  endfunction

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d crossing %0d: %s", cycle, crossing, message);
    end
  endtask

  task automatic flip(int address, int position);
    int tile;
    int index;
    tile  = position / TileW;
    index = position % TileW;
    case (tile)
      0: dut.u_ram.gen_tile[0].gen_macro.u_macro.flip_bit(address, index);
      1: dut.u_ram.gen_tile[1].gen_macro.u_macro.flip_bit(address, index);
      2: dut.u_ram.gen_tile[2].gen_macro.u_macro.flip_bit(address, index);
      3: dut.u_ram.gen_tile[3].gen_macro.u_macro.flip_bit(address, index);
      4: dut.u_ram.gen_tile[4].gen_macro.u_macro.flip_bit(address, index);
      5: dut.u_ram.gen_tile[5].gen_macro.u_macro.flip_bit(address, index);
      6: dut.u_ram.gen_tile[6].gen_macro.u_macro.flip_bit(address, index);
      7: dut.u_ram.gen_tile[7].gen_macro.u_macro.flip_bit(address, index);
      8: dut.u_ram.gen_tile[8].gen_macro.u_macro.flip_bit(address, index);
      9: dut.u_ram.gen_tile[9].gen_macro.u_macro.flip_bit(address, index);
      10: dut.u_ram.gen_tile[10].gen_macro.u_macro.flip_bit(address, index);
      default: $fatal(1, "no tile %0d", tile);
    endcase
  endtask

  // flip bits of one link word of a stored row
  task automatic upset(int row_crossing, int link, int count);
    int used[$];
    while (used.size() < count) begin
      int bit_index;
      bit_index = $urandom_range(EccWordW - 1);
      if (!(bit_index inside {used})) used.push_back(bit_index);
    end
    foreach (used[index]) begin
      flip(address_of[row_crossing], link * EccWordW + used[index]);
      flips[row_crossing][link].push_back(used[index]);
    end
  endtask

  function automatic aligned_row_t random_row();
    aligned_row_t row;
    for (int link = 0; link < NumLinks; link++) begin
      row[link].status = status_e'($urandom_range(3));
      row[link].stub   = (row[link].status == StatusMasked) ? '0 : $urandom();
    end
    return row;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // addresses of written rows, seen on the memory port, place the injected upsets. The write
  // falls in the cycle after the strobe, at whose edge the next crossing may already have begun,
  // so the row is noted at the strobe.
  int strobe_row;

  always @(posedge clk) begin
    if (rst_n && dut.ram_req && dut.write) begin
      address_of[strobe_row] = int'(dut.ram_addr);
    end
    if (rst_n && injected.strobe) begin
      strobe_row = crossing - 1;
    end
  end

  // output check in phase 1 of every crossing
  always @(negedge clk) begin
    if (!rst_n) begin
      // outputs clear at the first edge in reset
      if (!reset_q) begin
        check(!latency_row.strobe && !ecc_single && !ecc_double, "output active in reset");
      end
    end else begin
      check(latency_row.strobe == xing_q, "row strobe not in the cycle after the crossing strobe");
      if (latency_row.strobe) begin
        int depth;
        int row_crossing;
        bit stale;
        aligned_row_t expected;
        bit expect_single;
        bit expect_double;
        depth = effective_depth(depth_of[crossing-1]);
        row_crossing = crossing - depth;
        stale = !start_after.exists(crossing) || row_crossing < start_after[crossing];
        expect_single = 1'b0;
        expect_double = 1'b0;
        if (stale) begin
          for (int link = 0; link < NumLinks; link++) begin
            expected[link].status = StatusErrored;
            expected[link].stub   = '0;
          end
          stale_checked++;
        end else begin
          expected = rows[row_crossing];
          for (int link = 0; link < NumLinks; link++) begin
            if (flips.exists(row_crossing) && flips[row_crossing].exists(link)) begin
              if (flips[row_crossing][link].size() == 1) begin
                expect_single = 1'b1;
              end else begin
                expect_double = 1'b1;
                expected[link].status = StatusErrored;
                foreach (flips[row_crossing][link][index]) begin
                  if (flips[row_crossing][link][index] < StubW) begin
                    expected[link].stub[flips[row_crossing][link][index]] ^= 1'b1;
                  end
                end
              end
            end
          end
          rows_checked++;
        end
        check(latency_row.stale == stale, $sformatf(
              "stale %0b expected %0b for row %0d", latency_row.stale, stale, row_crossing));
        check(latency_row.row == expected, $sformatf("row of crossing %0d wrong", row_crossing));
        check(ecc_single == expect_single, "single-error event wrong");
        check(ecc_double == expect_double, "double-error event wrong");
        singles_seen += int'(expect_single);
        doubles_seen += int'(expect_double);
      end else begin
        check(!ecc_single && !ecc_double, "error event outside the row strobe");
      end
    end
  end

  // one crossing: the strobe cycle brings the row of the previous crossing, as the pattern
  // multiplexer delivers it, then one or, for a stretched crossing, two more cycles
  task automatic run_crossing(bit discontinuity = 1'b0, int cycles = 2);
    aligned_row_t row;
    crossing++;
    depth_of[crossing] = current_depth;
    row = random_row();
    rows[crossing-1] = row;
    timing.xing <= 1'b1;
    injected.row <= row;
    injected.strobe <= 1'b1;
    injected.discontinuity <= discontinuity;
    injected.bx <= 12'(crossing - 1);
    if (running) begin
      if (discontinuity || stream_start == NoStream) stream_start = crossing - 1;
    end
    start_after[crossing] = stream_start;
    @(posedge clk);
    xing_q <= 1'b1;
    timing.xing <= 1'b0;
    injected.strobe <= 1'b0;
    @(posedge clk);
    xing_q <= 1'b0;
    repeat (cycles - 2) @(posedge clk);
  endtask

  // the model follows the reset pin from the next edge
  task automatic set_reset(bit active);
    rst_n <= !active;
    running = !active;
    if (active) stream_start = NoStream;
  endtask

  task automatic run(int count, int upset_every = 0);
    for (int index = 0; index < count; index++) begin
      run_crossing(1'b0, ($urandom_range(49) == 0) ? 3 : 2);
      if (upset_every != 0 && $urandom_range(
              upset_every - 1
          ) == 0 && rst_n && address_of.exists(
              crossing - 2
          )) begin
        automatic int kind = $urandom_range(2);
        automatic int link = $urandom_range(NumLinks - 1);
        if (kind == 0) begin
          upset(crossing - 2, link, 1);
        end else if (kind == 1) begin
          upset(crossing - 2, link, 2);
        end else begin
          upset(crossing - 2, link, 1);
          upset(crossing - 2, (link + 1) % NumLinks, 1);
        end
      end
    end
  endtask

  task automatic set_depth(logic [LatencyAddrW-1:0] depth);
    cfg.depth <= depth;
    current_depth = int'(depth);
  endtask

  // flip bits of one link word of the code word held between the read and the decode, in the
  // strobe cycle that decodes it
  logic [NumLinks*EccWordW-1:0] held_code;

  task automatic upset_held(int link, int count);
    int row_crossing;
    int used[$];
    @(negedge clk);
    row_crossing = crossing - effective_depth(depth_of[crossing-1]);
    if (!start_after.exists(crossing) || row_crossing < start_after[crossing]) return;
    if (flips.exists(row_crossing) && flips[row_crossing].exists(link)) return;
    while (used.size() < count) begin
      int bit_index;
      bit_index = $urandom_range(EccWordW - 1);
      if (!(bit_index inside {used})) used.push_back(bit_index);
    end
    held_code = dut.read_code_q;
    foreach (used[index]) begin
      held_code[link*EccWordW+used[index]] ^= 1'b1;
      flips[row_crossing][link].push_back(used[index]);
    end
    force dut.read_code_q = held_code;
    @(posedge clk);
    #1;
    release dut.read_code_q;
    held_upsets++;
  endtask

  // upset one copy of a triplicated register for one cycle
  logic [LatencyAddrW-1:0] upset_value;
  logic upset_bit;

  task automatic upset_control(int which);
    int seu_cycles;
    seu_cycles = 0;
    @(negedge clk);
    upset_value = ~dut.write_address;
    if (which == 1) upset_value = ~dut.written;
    if (which == 3) upset_value = ~dut.depth_q;
    upset_bit = ~dut.write;
    if (which == 4) upset_bit = ~dut.stale_q;
    case (which)
      0: force dut.u_write_address.copy_q[0] = upset_value;
      1: force dut.u_written.copy_q[1] = upset_value;
      2: force dut.u_write.copy_q[2] = upset_bit;
      3: force dut.u_depth.copy_q[1] = upset_value;
      default: force dut.u_stale.copy_q[0] = upset_bit;
    endcase
    @(posedge clk);
    seu_cycles += int'(seu);
    #1;
    case (which)
      0: release dut.u_write_address.copy_q[0];
      1: release dut.u_written.copy_q[1];
      2: release dut.u_write.copy_q[2];
      3: release dut.u_depth.copy_q[1];
      default: release dut.u_stale.copy_q[0];
    endcase
    repeat (3) begin
      @(posedge clk);
      seu_cycles += int'(seu);
    end
    check(seu_cycles > 0, "voter mismatch not reported");
  endtask

  initial begin
    rst_n = 1'b0;
    timing.xing = 1'b0;
    timing.phase = 1'b0;
    timing.test_pulse = 1'b0;
    timing.apply_shadow = 1'b0;
    cfg.depth = LatencyAddrW'(DepthDefault);
    current_depth = DepthDefault;
    injected.row = '0;
    injected.strobe = 1'b0;
    injected.discontinuity = 1'b0;
    injected.bx = '0;
    running = 1'b0;
    repeat (5) @(posedge clk);

    // default depth from reset: stale rows, then data
    set_reset(1'b0);
    run(400);

    // shortest depth, and values below it
    set_depth(8);
    run(300, 4);
    set_depth(3);
    run(100, 4);
    set_depth(0);
    run(100, 4);

    // depth change with a discontinuity
    set_depth(40);
    run_crossing(1'b1);
    run(200, 4);

    // discontinuity alone
    run(10);
    run_crossing(1'b1);
    run(100, 3);

    // upsets of the held code word are corrected and counted as memory errors
    for (int index = 0; index < 80; index++) begin
      fork
        run_crossing();
        upset_held($urandom_range(NumLinks - 1), $urandom_range(1, 2));
      join
    end

    // longest depth
    set_depth(DepthMax);
    run_crossing(1'b1);
    run(2300, 8);

    // depth changes without a discontinuity
    for (int change = 0; change < 20; change++) begin
      set_depth($urandom_range(8, 300));
      run($urandom_range(5, 400), 6);
    end

    // reset in mid-traffic, released with a crossing strobe
    set_depth(20);
    run(100, 5);
    set_reset(1'b1);
    run(7);
    set_reset(1'b0);
    run(200, 5);

    // reset in the middle of a crossing
    run_crossing(1'b0, 2);
    run_crossing(1'b0, 3);
    set_reset(1'b1);
    repeat (3) @(posedge clk);
    set_reset(1'b0);
    @(posedge clk);
    run(300, 5);

    // single upsets of triplicated control state leave the data untouched
    for (int which = 0; which < 5; which++) begin
      fork
        run(20, 5);
        begin
          repeat (15) @(posedge clk);
          upset_control(which);
        end
      join
    end
    check(!seu, "voter mismatch persists");

    // random depths and discontinuities
    for (int change = 0; change < 40; change++) begin
      set_depth($urandom_range(0, 1023));
      run_crossing($urandom_range(1));
      run($urandom_range(10, 600), 5);
    end

    repeat (4) @(posedge clk);
    check(rows_checked > 10000 && stale_checked > 1000, "too few rows checked");
    check(singles_seen > 100 && doubles_seen > 100, "too few upsets reached the output");
    check(held_upsets > 40, "too few upsets of the held code word");
    $display("rows %0d, stale rows %0d, single upsets %0d, double upsets %0d, held-word upsets %0d",
             rows_checked, stale_checked, singles_seen, doubles_seen, held_upsets);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_latency_buffer failed");
    $finish;
  end

endmodule
