module tb_coord_path;
  import sey_pkg::*;

  localparam int MaxCrossings = 40000;
  localparam int StretchPercent = 5;
  localparam int QuietCrossings = 300;
  localparam int Rewrites = 600;
  localparam int EnableSteps = 16;

  logic clk;
  logic rst_n;
  logic ecc_single;
  logic ecc_double;
  logic seu;
  logic [FrameW-1:0] frame;
  logic frame_strobe;

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_coord_if coord ();
  sey_coord_access_if access ();
  sey_aligned_if aligned ();

  sey_coord_lut u_coord_lut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .timing      (timing),
      .cfg         (cfg),
      .coord       (coord),
      .access      (access),
      .ecc_single_o(ecc_single),
      .ecc_double_o(ecc_double),
      .seu_o       (seu)
  );

  sey_selector u_selector (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .aligned (aligned),
      .coord   (coord),
      .frame_o (frame),
      .strobe_o(frame_strobe)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int passed;
  int failed;
  int converted_slots;
  int raw_slots;
  int stretches;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // reference code word: Hsiao columns of weight 3, then 5, in ascending order
  function automatic logic [CoordWordW-1:0] encode(logic [AngleW-1:0] angle);
    logic [CoordCheckW-1:0] check_bits;
    int found;
    check_bits = '0;
    found = 0;
    for (int weight = 3; weight <= CoordCheckW; weight += 2) begin
      for (int value = 0; value < (1 << CoordCheckW); value++) begin
        if ($countones(value) == weight && found < AngleW) begin
          if (angle[found]) check_bits ^= CoordCheckW'(value);
          found++;
        end
      end
    end
    return {check_bits, angle};
  endfunction

  // table contents as this testbench wrote them
  logic [AngleW-1:0] table_angle[NumLinks][CoordDepth];

  // Slot formats: {0, BC0, quality, angle, payload 13:0} when converted, the stub with bit 31
  // set otherwise. The position is payload bits 21:14, stub bits 22:16 and 14.
  function automatic stub_t slot_stub(stub_t stub, logic [AngleW-1:0] angle, logic convert);
    if (convert) return {1'b0, stub[30], stub[26:23], angle, stub[13:0]};
    return {1'b1, stub[30:0]};
  endfunction

  function automatic logic [StubPositionW-1:0] position_of(stub_t stub);
    return {stub[22:16], stub[14]};
  endfunction

  // best four valid words, ties to the lower link
  function automatic slot_t [NumSlots-1:0] reference_frame(aligned_row_t row,
                                                           logic [NumLinks-1:0] convert);
    slot_t [NumSlots-1:0] result;
    logic  [NumLinks-1:0] taken;
    result = '0;
    taken  = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      int best;
      best = -1;
      for (int link = 0; link < NumLinks; link++) begin
        if (row[link].status == StatusValid && !taken[link] &&
            (best < 0 || row[link].stub[26:23] > row[best].stub[26:23])) begin
          best = link;
        end
      end
      if (best >= 0) begin
        taken[best] = 1'b1;
        result[slot].valid = 1'b1;
        result[slot].link = 4'(best);
        result[slot].stub = slot_stub(
            row[best].stub, table_angle[best][position_of(row[best].stub)], convert[best]);
      end
    end
    return result;
  endfunction

  // Access from the control side: the request is held until its one-cycle acknowledge. The
  // entry changes at the first free edge, the end of a phase-0 cycle without a row load.
  logic tick;

  task automatic table_write(input int link, input int entry, input logic [AngleW-1:0] angle);
    @(negedge clk);
    access.req = 1'b1;
    access.we = 1'b1;
    access.table_index = LinkIdxW'(link);
    access.entry = CoordAddrW'(entry);
    access.wdata = encode(angle);
    @(posedge clk iff (!timing.phase && !tick));
    table_angle[link][entry] = angle;
    @(posedge clk iff access.ack);
    @(negedge clk);
    access.req = 1'b0;
  endtask

  // Row register in the aligner's timing: the row and the table positions load at the end of the
  // cycle after the crossing's first cycle, which is the middle cycle (phase 0) of a stretched
  // crossing, and the row strobe follows in the first cycle of the next crossing.
  aligned_row_t row_d;
  aligned_row_t row_q;
  aligned_row_t row_at_load;
  logic [NumLinks-1:0] convert_at_load;
  slot_t [NumSlots-1:0] expected_frames[$];

  assign aligned.row = row_q;
  assign aligned.bx = '0;
  assign aligned.discontinuity = 1'b0;
  assign aligned.out_of_sync = '0;
  assign coord.load = tick;

  for (genvar link = 0; link < NumLinks; link++) begin : g_position
    assign coord.position[link] = position_of(row_d[link].stub);
  end

  always_ff @(posedge clk) begin
    if (tick) row_q <= row_d;
  end

  // frames against the rows
  always @(negedge clk) begin
    if (rst_n && frame_strobe) begin
      slot_t [NumSlots-1:0] expected;
      check(expected_frames.size() > 0, "frame without a row");
      if (expected_frames.size() > 0) begin
        expected = expected_frames.pop_front();
        check(frame == expected, $sformatf("frame %h, expected %h", frame, expected));
        for (int slot = 0; slot < NumSlots; slot++) begin
          if (expected[slot].valid && !expected[slot].stub[31]) converted_slots++;
          if (expected[slot].valid && expected[slot].stub[31]) raw_slots++;
        end
      end
    end
  end

  task automatic run_crossings();
    logic stretched;
    for (int crossing = 0; crossing < MaxCrossings; crossing++) begin
      // first cycle, with the strobe of the row loaded in the crossing before
      timing.xing = 1'b1;
      timing.phase = 1'b0;
      tick = 1'b0;
      aligned.strobe = crossing > 0;
      if (crossing > 0) expected_frames.push_back(reference_frame(row_at_load, convert_at_load));
      @(posedge clk);
      #1;
      aligned.strobe = 1'b0;
      timing.xing = 1'b0;

      // row load
      stretched = crossing > QuietCrossings && $urandom_range(99) < StretchPercent;
      timing.phase = !stretched;
      tick = 1'b1;
      for (int link = 0; link < NumLinks; link++) begin
        automatic int pick = $urandom_range(9);
        row_d[link].status = pick < 6 ? StatusValid : pick < 8 ? StatusEmpty : StatusErrored;
        row_d[link].stub   = $urandom();
      end
      row_at_load = row_d;
      convert_at_load = cfg.coord_enable;
      @(posedge clk);
      #1;
      tick = 1'b0;

      // third cycle of a stretched crossing
      if (stretched) begin
        stretches++;
        timing.phase = 1'b1;
        @(posedge clk);
        #1;
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    converted_slots = 0;
    raw_slots = 0;
    stretches = 0;
    rst_n = 1'b0;
    tick = 1'b0;
    timing.xing = 1'b0;
    timing.phase = 1'b1;
    timing.bx = '0;
    timing.l1a = 1'b0;
    timing.evt = '0;
    timing.bc0 = 1'b0;
    timing.bcr = 1'b0;
    timing.ecr = 1'b0;
    timing.resync = 1'b0;
    timing.test_pulse = 1'b0;
    timing.rephase = 1'b0;
    timing.apply_shadow = 1'b0;
    aligned.strobe = 1'b0;
    access.req = 1'b0;
    access.we = 1'b0;
    access.table_index = '0;
    access.entry = '0;
    access.wdata = '0;
    access.status_clear = 1'b0;
    cfg.coord_enable = '0;
    row_d = '0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    fork
      run_crossings();

      // every entry written under traffic, conversion turned on one link at a time at the start of
      // a crossing, then entries rewritten with every table converted
      begin
        for (int link = 0; link < NumLinks; link++) begin
          for (int entry = 0; entry < CoordDepth; entry++) begin
            table_write(link, entry, AngleW'($urandom()));
          end
        end
        for (int step = 0; step < EnableSteps; step++) begin
          @(negedge clk iff timing.xing);
          cfg.coord_enable[step] = 1'b1;
          repeat (40) @(posedge clk);
        end
        repeat (Rewrites) table_write($urandom_range(15), $urandom_range(255), AngleW'($urandom()));
        repeat (2000) @(posedge clk);
      end
    join_any
    disable fork;

    check(converted_slots > 0 && raw_slots > 0, "both slot formats seen");
    check(!ecc_single && !ecc_double && !seu, "no table error or upset reported");
    $display("%0d stretched crossings, %0d converted and %0d raw slots", stretches,
             converted_slots, raw_slots);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_coord_path failed");
    $finish;
  end

endmodule
