  // pattern playback

  localparam int PatternLinkFirst = 0;
  localparam int PatternLinkSecond = 9;
  localparam int PatternLinkThird = 5;
  localparam int PatternAccessWord = 1;

  // keeps an accept or a command already scheduled in the same crossing
  function automatic void pattern_accept_at(input longint w);
    if (sched_cmd.exists(w)) sched_cmd[w] |= 64'h8;
    else at(w, 1, CmdIdleCode);
  endfunction

  function automatic void pattern_command_at(input longint w, input int code);
    if (sched_cmd.exists(w)) sched_cmd[w] = (sched_cmd[w] & ~64'h7) | longint'(code & 7);
    else at(w, 0, code);
  endfunction

  // accepts whose windows together hold every row from first to last, one accept per crossing
  function automatic void pattern_accepts_over(input longint first, input longint last);
    longint lead;
    lead = longint'(sm_active(ActDepth) - MatchOffsetK);
    for (longint t = first + lead - sm_active(ActWindow) + 1; t <= last + lead; t++) begin
      pattern_accept_at(t);
    end
  endfunction

  // accepts over the rows that a register write just sent can change
  function automatic void pattern_accepts_after_write(input int rows_after);
    longint lo, hi;
    smp_last_write(lo, hi);
    pattern_accepts_over(lo, hi + rows_after);
  endfunction

  // random words with a random stub valid bit from one address on, auto-incrementing; one word can
  // be made valid with quality 15 so that every frame of its row shows it
  task automatic pattern_load(input int link, input int first, input int words,
                              inout int unsigned rng, input int best_word = -1);
    logic [31:0] word;
    wr(RegPatternAddr, 32'h8000_0000 | 32'((link << 8) | first));
    for (int i = 0; i < words; i++) begin
      word = xorshift(rng);
      if (i == best_word) word[27:23] = 5'b1_1111;
      wr(RegPatternData, word);
    end
  endtask

  task automatic pattern_readback(input int link, input int address);
    logic [31:0] d[];
    bit ok;
    longint cap;
    wr(RegPatternAddr, 32'((link << 8) | address));
    u_i2c.reg_read(RegPatternAddr, 2, d, ok, cap);
    smp_data_read();
    check(ok, "I2C read of PATTERN_ADDR and PATTERN_DATA acknowledged");
    if (ok) begin
      check(d[0] == smp_addr_reg(), $sformatf("PATTERN_ADDR %08x, model %08x", d[0], smp_addr_reg()
            ));
      check(d[1] == smp_data_reg(), $sformatf(
            "pattern word %0d of link %0d read back as %08x, model %08x",
            address,
            link,
            d[1],
            smp_data_reg()
            ));
    end
  endtask

  // READOUT_STATUS bit 10 where the model has playback steady around the capture
  task automatic pattern_check_playing(input int expected, input string when);
    logic [31:0] d[];
    bit ok;
    longint cap;
    int model;
    u_i2c.reg_read(RegReadoutStatus, 1, d, ok, cap);
    model = smp_playing(cap - 8, cap + 8);
    check(
        model == expected, $sformatf(
        "model playback state %0d around crossing %0d %s, expected %0d", model, cap, when, expected
        ));
    check(ok && int'(d[0][10]) == expected, $sformatf(
          "READOUT_STATUS %08x %s, pattern playing bit expected %0d", d[0], when, expected));
  endtask

  task automatic test_pattern();
    int unsigned rng;
    int unsigned seed;
    longint pulse;
    logic [31:0] word;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = seed * 32'h2C1B_3C6D + 32'h297A_2D39;
    bring_up();
    tready_low_pct = 10;

    // five words on two links and three on a third; the third link is reached by the carry from
    // word 255 of the link below it
    pattern_load(PatternLinkFirst, 0, 5, rng, PatternAccessWord);
    pattern_load(PatternLinkSecond, 0, 5, rng);
    pattern_load(PatternLinkThird - 1, 255, 4, rng);
    // bit 30 is left out: auto-increment has read back a word never written, whose power-up
    // contents may hold a double error
    rd(RegPatternAddr, word);
    word[30] = 1'b0;
    check(word == smp_addr_reg(), $sformatf(
          "PATTERN_ADDR %08x after the carry into link %0d, model %08x",
          word,
          PatternLinkThird,
          smp_addr_reg()
          ));
    pattern_readback(PatternLinkSecond, 3);

    // looping playback of five words on two links, started by a test pulse and restarted by another
    wr(RegPatternEnable, 32'((1 << PatternLinkFirst) | (1 << PatternLinkSecond)));
    wr(RegPatternControl, 32'h0000_0304);
    pulse = w_now + 12;
    pattern_command_at(pulse, int'(CmdTestPulse));
    pattern_accepts_over(pulse, pulse + 8);
    pattern_command_at(pulse + 23, int'(CmdTestPulse));
    pattern_accepts_over(pulse + 23, pulse + 31);
    accept_ppm = 20000;
    wait_until(pulse + 40);
    pattern_check_playing(1, "during looping playback");
    wr(RegCommand, 32'(1 << CmdBitPatternStop));
    pattern_accepts_after_write(4);
    wait_x(20);

    // one-shot playback of three words on three links, started by COMMAND, one of them disabled and
    // so masked outside playback; a test pulse while the start on test pulse is off does nothing
    wr(RegLinkEnable, 32'hFFFF & ~32'(1 << PatternLinkThird));
    wr(RegPatternEnable,
       32'((1 << PatternLinkFirst) | (1 << PatternLinkSecond) | (1 << PatternLinkThird)));
    wr(RegPatternControl, 32'h0000_0002);
    pulse = w_now + 8;
    pattern_command_at(pulse, int'(CmdTestPulse));
    pattern_accepts_over(pulse, pulse + 6);
    wait_until(pulse + 4);
    wr(RegCommand, 32'(1 << CmdBitPatternStart));
    pattern_accepts_after_write(6);
    wait_x(200);
    pattern_check_playing(0, "after one-shot playback");

    // looping playback of three words, a word rewritten and read back while it plays, then a start
    // and a stop in one write
    wr(RegPatternControl, 32'h0000_0102);
    wr(RegCommand, 32'(1 << CmdBitPatternStart));
    pattern_accepts_after_write(6);
    wait_x(20);
    wr(RegPatternAddr, 32'((PatternLinkFirst << 8) | PatternAccessWord));
    word = xorshift(rng);
    word[27:23] = 5'b1_1111;
    wr(RegPatternData, word);
    pattern_accepts_after_write(8);
    pattern_readback(PatternLinkFirst, PatternAccessWord);
    wr(RegCommand, 32'((1 << CmdBitPatternStart) | (1 << CmdBitPatternStop)));
    pattern_accepts_after_write(4);
    wait_x(sm_active(ActDepth) + 40);
    accept_ppm = 0;

    $display(
        "[tb] pattern rows %0d, words %0d, starts %0d (%0d by test pulse), loops %0d, ends %0d, stops %0d",
        smp_stat(PatStatRows), smp_stat(PatStatWords), smp_stat(PatStatStarts), smp_stat(
        PatStatPulseStarts), smp_stat(PatStatLoops), smp_stat(PatStatEnds), smp_stat(PatStatStops));
    $display(
        "[tb] pattern register writes settled %0d, frames and fragments that narrowed a timing %0d",
        smp_stat(PatStatSettled), smp_stat(PatStatPruned));
    check(smp_stat(PatStatStarts) == 4 && smp_stat(PatStatPulseStarts) == 2,
          "two starts by test pulse and two by COMMAND");
    check(smp_stat(PatStatLoops) > 4 && smp_stat(PatStatEnds) == 1 && smp_stat(PatStatStops) == 2,
          "looping, one-shot end and two stops played");
    check(smp_stat(PatStatUnwritten) == 0, "playback read only words written by the test");
  endtask
