module tb_selector;
  import sey_pkg::*;

  // rows leave the aligner in phase 1 and the pattern multiplexer in phase 0 of the next crossing,
  // where the frame is due one cycle later, in phase 1
  localparam int ExpectedDelay = 1;
  localparam int RandomRows = 20000;
  localparam int WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  logic [FrameW-1:0] frame;
  logic frame_strobe;

  sey_aligned_if injected ();
  sey_coord_if coord ();

  sey_selector dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .aligned (injected),
      .coord   (coord),
      .frame_o (frame),
      .strobe_o(frame_strobe)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int passed = 0;
  int failed = 0;
  int cycle;
  int strobe_cycles[$];
  slot_t [NumSlots-1:0] expected_frames[$];
  logic [NumLinks-1:0] convert_mask;
  logic [NumLinks-1:0][AngleW-1:0] angles;

  // A converted slot carries {0, BC0, quality, angle, payload 13:0} and a raw slot the stub with
  // bit 31 set.
  function automatic stub_t slot_stub(stub_t stub, logic [AngleW-1:0] angle, logic convert);
    if (convert) return {1'b0, stub[30], stub[26:23], angle, stub[13:0]};
    return {1'b1, stub[30:0]};
  endfunction

  // reference: repeated choice of the best remaining valid word, scanning links upwards
  function automatic slot_t [NumSlots-1:0] reference_frame(
      aligned_row_t row, logic [NumLinks-1:0][AngleW-1:0] angle, logic [NumLinks-1:0] convert);
    slot_t [NumSlots-1:0] result;
    logic  [NumLinks-1:0] taken;
    result = '0;
    taken  = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      int best;
      best = -1;
      for (int link = 0; link < NumLinks; link++) begin
        if (row[link].status == StatusValid && !taken[link]) begin
          if (best < 0 || row[link].stub[26:23] > row[best].stub[26:23]) begin
            best = link;
          end
        end
      end
      if (best >= 0) begin
        taken[best] = 1'b1;
        result[slot].valid = 1'b1;
        result[slot].link = 4'(best);
        result[slot].stub = slot_stub(row[best].stub, angle[best], convert[best]);
      end
    end
    return result;
  endfunction

  function automatic stub_t make_stub(logic [QualityW-1:0] quality, bit valid_bit);
    stub_t stub;
    stub = $urandom();
    stub[26:23] = quality;
    stub[27] = valid_bit;
    return stub;
  endfunction

  function automatic aligned_word_t make_word(status_e status, logic [QualityW-1:0] quality);
    aligned_word_t word;
    word.status = status;
    word.stub   = (status == StatusMasked) ? '0 : make_stub(quality, status == StatusValid);
    return word;
  endfunction

  task automatic check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, message);
    end
  endtask

  // Angles change in every cycle and are valid only with the row strobe, as the tables give them.
  task automatic scramble_angles();
    for (int link = 0; link < NumLinks; link++) coord.angle[link] <= AngleW'($urandom());
    coord.convert <= NumLinks'($urandom());
  endtask

  // one crossing of two or, rarely, three cycles; the row is held until the next strobe
  task automatic send_row(aligned_row_t row, int cycles = 2);
    for (int link = 0; link < NumLinks; link++) angles[link] = AngleW'($urandom());
    injected.row <= row;
    injected.strobe <= 1'b1;
    injected.bx <= 12'(cycle);
    injected.discontinuity <= 1'b0;
    coord.angle <= angles;
    coord.convert <= convert_mask;
    expected_frames.push_back(reference_frame(row, angles, convert_mask));
    @(posedge clk);
    injected.strobe <= 1'b0;
    scramble_angles();
    repeat (cycles - 1) @(posedge clk);
  endtask

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // checker side: strobe position and frame contents
  always @(negedge clk) begin
    if (rst_n && injected.strobe) begin
      strobe_cycles.push_back(cycle + ExpectedDelay);
    end
    if (!rst_n) begin
      strobe_cycles.delete();
      expected_frames.delete();
    end
    if (rst_n && frame_strobe) begin
      slot_t [NumSlots-1:0] expected;
      check(strobe_cycles.size() > 0 && strobe_cycles[0] == cycle, $sformatf(
            "strobe without a row %0d cycles earlier", ExpectedDelay));
      if (strobe_cycles.size() > 0) void'(strobe_cycles.pop_front());
      if (expected_frames.size() > 0) begin
        expected = expected_frames.pop_front();
        check(frame == expected, $sformatf("frame %h expected %h", frame, expected));
      end else begin
        check(1'b0, "frame without a row");
      end
    end else if (rst_n) begin
      check(strobe_cycles.size() == 0 || strobe_cycles[0] != cycle, "strobe missing");
    end
  end

  aligned_row_t row;

  initial begin
    rst_n = 1'b0;
    injected.row = '0;
    injected.strobe = 1'b0;
    injected.bx = '0;
    injected.discontinuity = 1'b0;
    coord.angle = '0;
    coord.convert = '0;
    convert_mask = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // all qualities equal
    for (int quality = 0; quality < 16; quality += 5) begin
      for (int link = 0; link < NumLinks; link++) row[link] = make_word(StatusValid, quality);
      send_row(row);
    end

    // nothing valid
    for (int link = 0; link < NumLinks; link++) row[link] = make_word(StatusEmpty, 15);
    send_row(row);
    for (int link = 0; link < NumLinks; link++) begin
      row[link] = make_word(status_e'(link % 4 == 1 ? 0 : link % 4), 15);
    end
    send_row(row);

    // exactly four valid, and fewer
    for (int count = 1; count <= 4; count++) begin
      for (int trial = 0; trial < 20; trial++) begin
        automatic int chosen = 0;
        for (int link = 0; link < NumLinks; link++) row[link] = make_word(StatusEmpty, 15);
        while (chosen < count) begin
          automatic int link = $urandom_range(NumLinks - 1);
          if (row[link].status != StatusValid) begin
            row[link] = make_word(StatusValid, $urandom_range(15));
            chosen++;
          end
        end
        send_row(row);
      end
    end

    // ties across many links
    for (int trial = 0; trial < 50; trial++) begin
      for (int link = 0; link < NumLinks; link++) begin
        row[link] = make_word(StatusValid, 8 + $urandom_range(1));
      end
      send_row(row);
      for (int link = 0; link < NumLinks; link++) begin
        row[link] = make_word($urandom_range(1) ? StatusValid : StatusEmpty, 3 * $urandom_range(2));
      end
      send_row(row);
    end

    // masked and errored words with the highest quality lose to valid ones
    for (int trial = 0; trial < 50; trial++) begin
      for (int link = 0; link < NumLinks; link++) begin
        if (link % 3 == 0) row[link] = make_word(StatusValid, $urandom_range(14));
        else if (link % 3 == 1) row[link] = make_word(StatusErrored, 15);
        else row[link] = make_word(StatusMasked, 15);
        if (row[link].status == StatusErrored) row[link].stub[27] = 1'b1;
      end
      row[1].stub[26:23] = 4'hF;
      send_row(row);
    end

    // a three-cycle crossing and back-to-back rows
    for (int trial = 0; trial < 20; trial++) begin
      for (int link = 0; link < NumLinks; link++) begin
        row[link] = make_word(status_e'($urandom_range(3)), $urandom_range(15));
      end
      send_row(row, (trial % 4 == 0) ? 3 : 2);
    end

    // reset in mid-traffic
    for (int link = 0; link < NumLinks; link++) row[link] = make_word(StatusValid, 9);
    injected.row <= row;
    injected.strobe <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b0;
    injected.strobe <= 1'b0;
    repeat (2) @(posedge clk);
    check(
        !frame_strobe && frame[36] == 1'b0 && frame[73] == 1'b0 && frame[110] == 1'b0 &&
          frame[147] == 1'b0,
        "valid bits or strobe high in reset");
    injected.strobe <= 1'b1;
    @(posedge clk);
    injected.strobe <= 1'b0;
    @(posedge clk);
    check(!frame_strobe && frame == '0, "frame not clear in reset");
    rst_n <= 1'b1;
    @(posedge clk);

    // the first row after reset
    for (int link = 0; link < NumLinks; link++) row[link] = make_word(StatusValid, link);
    send_row(row);

    // conversion on every link, on none and on some, with every status
    for (int trial = 0; trial < 60; trial++) begin
      convert_mask = (trial % 3 == 0) ? '1 : (trial % 3 == 1) ? '0 : NumLinks'($urandom());
      for (int link = 0; link < NumLinks; link++) begin
        row[link] = make_word(status_e'($urandom_range(3)), $urandom_range(15));
      end
      send_row(row);
    end

    // bit 31 clear in raw words, and a converted row with nothing valid
    convert_mask = 16'h00FF;
    for (int trial = 0; trial < 20; trial++) begin
      for (int link = 0; link < NumLinks; link++) begin
        row[link] = make_word(StatusValid, $urandom_range(15));
        row[link].stub[31] = 1'b0;
      end
      send_row(row);
    end
    convert_mask = '1;
    for (int link = 0; link < NumLinks; link++) row[link] = make_word(StatusEmpty, 15);
    send_row(row);

    // random rows
    for (int trial = 0; trial < RandomRows; trial++) begin
      convert_mask = (trial % 4 == 0) ? '0 : NumLinks'($urandom());
      for (int link = 0; link < NumLinks; link++) begin
        automatic int pick = $urandom_range(9);
        row[link] = make_word(
            pick < 5 ? StatusValid : pick < 8 ? StatusEmpty :
                              pick < 9 ? StatusErrored : StatusMasked,
            $urandom_range(
                15)
        );
      end
      send_row(row, ($urandom_range(99) == 0) ? 3 : 2);
    end

    repeat (6) @(posedge clk);
    check(expected_frames.size() == 0, "frames missing at the end");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_selector failed");
    $finish;
  end

endmodule
