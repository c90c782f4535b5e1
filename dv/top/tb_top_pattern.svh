  // pattern playback

  localparam int PatternLinkFirst = 0;
  localparam int PatternLinkSecond = 9;
  localparam int PatternLinkThird = 5;
  localparam int PatternAccessWord = 1;
  localparam int PatternLinkUpset = 12;
  localparam int PatternUpsetWords = 4;
  localparam int PatternSingleWord = 1;
  localparam int PatternDoubleWord = 2;
  localparam int PatternMacroW = 64;
  localparam int PatternEccMemory = 1;
  localparam int PatternCounterCorrected = CounterBaseMonitor + MonEccBase + 2 * PatternEccMemory;
  localparam int PatternCounterUncorrectable = PatternCounterCorrected + 1;

  // the code word of link n sits in bits 39n + 38 : 39n of the memory row, across the ten macros,
  // with its data bits at the bottom
  function automatic logic pattern_macro_bit(input int link, input int address, input int index);
`ifndef SEY_GLS
    int position;
    logic [PatternMacroW-1:0] row;
    position = link * PatternWordW + index;
    case (position / PatternMacroW)
      0: row = u_dut.u_pattern.u_ram.gen_tile[0].gen_macro.u_macro.u_core.memory[address];
      1: row = u_dut.u_pattern.u_ram.gen_tile[1].gen_macro.u_macro.u_core.memory[address];
      2: row = u_dut.u_pattern.u_ram.gen_tile[2].gen_macro.u_macro.u_core.memory[address];
      3: row = u_dut.u_pattern.u_ram.gen_tile[3].gen_macro.u_macro.u_core.memory[address];
      4: row = u_dut.u_pattern.u_ram.gen_tile[4].gen_macro.u_macro.u_core.memory[address];
      5: row = u_dut.u_pattern.u_ram.gen_tile[5].gen_macro.u_macro.u_core.memory[address];
      6: row = u_dut.u_pattern.u_ram.gen_tile[6].gen_macro.u_macro.u_core.memory[address];
      7: row = u_dut.u_pattern.u_ram.gen_tile[7].gen_macro.u_macro.u_core.memory[address];
      8: row = u_dut.u_pattern.u_ram.gen_tile[8].gen_macro.u_macro.u_core.memory[address];
      9: row = u_dut.u_pattern.u_ram.gen_tile[9].gen_macro.u_macro.u_core.memory[address];
      default: row = 'x;
    endcase
    return row[position%PatternMacroW];
`else
    $fatal(1, "pattern_macro_bit reads the macro models, which a netlist build does not have");
    return 1'b0;
`endif
  endfunction

  task automatic pattern_macro_flip(input int link, input int address, input int index);
`ifndef SEY_GLS
    int position, offset;
    position = link * PatternWordW + index;
    offset   = position % PatternMacroW;
    case (position / PatternMacroW)
      0: u_dut.u_pattern.u_ram.gen_tile[0].gen_macro.u_macro.flip_bit(address, offset);
      1: u_dut.u_pattern.u_ram.gen_tile[1].gen_macro.u_macro.flip_bit(address, offset);
      2: u_dut.u_pattern.u_ram.gen_tile[2].gen_macro.u_macro.flip_bit(address, offset);
      3: u_dut.u_pattern.u_ram.gen_tile[3].gen_macro.u_macro.flip_bit(address, offset);
      4: u_dut.u_pattern.u_ram.gen_tile[4].gen_macro.u_macro.flip_bit(address, offset);
      5: u_dut.u_pattern.u_ram.gen_tile[5].gen_macro.u_macro.flip_bit(address, offset);
      6: u_dut.u_pattern.u_ram.gen_tile[6].gen_macro.u_macro.flip_bit(address, offset);
      7: u_dut.u_pattern.u_ram.gen_tile[7].gen_macro.u_macro.flip_bit(address, offset);
      8: u_dut.u_pattern.u_ram.gen_tile[8].gen_macro.u_macro.flip_bit(address, offset);
      9: u_dut.u_pattern.u_ram.gen_tile[9].gen_macro.u_macro.flip_bit(address, offset);
      default: check(0, $sformatf("no pattern macro holds bit %0d of the memory row", position));
    endcase
`else
    $fatal(1, "pattern_macro_flip reads the macro models, which a netlist build does not have");
`endif
  endtask

  function automatic logic [31:0] pattern_stored_data(input int link, input int address);
    logic [31:0] data;
    for (int i = 0; i < StubW; i++) data[i] = pattern_macro_bit(link, address, i);
    return data;
  endfunction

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

  // the I2C bit timing is whole crossings, so every edge of the writes that start at the negedge
  // this returns on is first seen by the core in the given phase
  task automatic pattern_i2c_phase(input int phase);
    longint since;
    forever begin
      @(negedge clk_core);
      since = longint'($time) + CorePeriodPs / 2 - t_now_crossing;
      if (int'((since % CrossingPs) / CorePeriodPs) == phase) break;
    end
  endtask

  function automatic longint pattern_model_corrected();
    return smp_stat(PatStatPlayCorrected) + smp_stat(PatStatReadCorrected);
  endfunction

  function automatic longint pattern_model_uncorrectable();
    return smp_stat(PatStatPlayUncorrectable) + smp_stat(PatStatReadUncorrectable);
  endfunction

  // the two pattern ECC counters against the model's counts since the given ones
  task automatic pattern_check_ecc_counters(input longint corrected_base,
                                            input longint uncorrectable_base, input string when);
    logic [31:0] v;
    longint corrected, uncorrectable;
    corrected = pattern_model_corrected() - corrected_base;
    uncorrectable = pattern_model_uncorrectable() - uncorrectable_base;
    rd_counter(PatternCounterCorrected, v);
    check(longint'(v[15:0]) == corrected, $sformatf(
          "pattern corrected count %0d %s, model %0d", v[15:0], when, corrected));
    rd_counter(PatternCounterUncorrectable, v);
    check(longint'(v[15:0]) == uncorrectable, $sformatf(
          "pattern uncorrectable count %0d %s, model %0d", v[15:0], when, uncorrectable));
  endtask

  // a single and a double error in words of one link, played in a loop started by a test pulse and
  // stopped over I2C, then read back; the double error flips two check bits, so the stored data
  // bits are the written stub
  task automatic pattern_upset_play(inout int unsigned rng);
    logic [31:0] written[PatternUpsetWords];
    logic [31:0] stored;
    logic [31:0] v;
    int data_bit;
    int check_first, check_second;
    longint pulse;
    longint corrected_base, uncorrectable_base;

    wr(RegPatternAddr, 32'h8000_0000 | 32'(PatternLinkUpset << 8));
    for (int i = 0; i < PatternUpsetWords; i++) begin
      written[i] = xorshift(rng);
      if (i == PatternDoubleWord) written[i][27:23] = 5'b1_1111;
      wr(RegPatternData, written[i]);
    end
    for (int i = 0; i < PatternUpsetWords; i++) begin
      stored = pattern_stored_data(PatternLinkUpset, i);
      check(stored == written[i], $sformatf(
            "data bits of word %0d of link %0d in the pattern macros %08x, written %08x",
            i,
            PatternLinkUpset,
            stored,
            written[i]
            ));
    end

    // upsets
    data_bit = int'(xorshift(rng) % StubW);
    check_first = int'(xorshift(rng) % EccCheckW);
    check_second = (check_first + 1 + int'(xorshift(rng) % (EccCheckW - 1))) % EccCheckW;
    pattern_macro_flip(PatternLinkUpset, PatternSingleWord, data_bit);
    smp_upset(PatternLinkUpset, PatternSingleWord, 32'(1) << data_bit, 1);
    pattern_macro_flip(PatternLinkUpset, PatternDoubleWord, StubW + check_first);
    pattern_macro_flip(PatternLinkUpset, PatternDoubleWord, StubW + check_second);
    smp_upset(PatternLinkUpset, PatternDoubleWord, 0, 2);
    $display(
        "[tb] link %0d: data bit %0d of word %0d and check bits %0d and %0d of word %0d flipped",
        PatternLinkUpset, data_bit, PatternSingleWord, check_first, check_second,
        PatternDoubleWord);

    // counters and alarms from here on; the auto-increment above has read a word never written
    wr(RegCounterClear, 32'(PatternCounterCorrected), 1'b0);
    wr(RegCounterClear, 32'(PatternCounterUncorrectable), 1'b0);
    wr(RegAlarm, 32'((1 << AlarmEccCorrected) | (1 << AlarmEccUncorrectable)), 1'b0);
    corrected_base = pattern_model_corrected();
    uncorrectable_base = pattern_model_uncorrectable();
    pattern_check_ecc_counters(corrected_base, uncorrectable_base, "after the clear");
    rd(RegAlarm, v);
    check(v[AlarmEccCorrected] == 1'b0 && v[AlarmEccUncorrectable] == 1'b0, $sformatf(
          "ALARM %04x after the clear, ECC bits expected clear", v[15:0]));

    // looping playback of the four words
    wr(RegPatternEnable, 32'(1 << PatternLinkUpset));
    wr(RegPatternControl, 32'h0000_0300 | 32'(PatternUpsetWords - 1));
    pulse = w_now + 8;
    pattern_command_at(pulse, int'(CmdTestPulse));
    pattern_accepts_over(pulse, pulse + 3 * PatternUpsetWords);
    accept_ppm = 20000;
    wait_until(pulse + 40);
    wr(RegCommand, 32'(1 << CmdBitPatternStop));
    pattern_accepts_after_write(2 * PatternUpsetWords);
    wait_x(20);

    // a start whose SCL edges the core first sees in phase 0 and a stop seen in phase 1
    pattern_i2c_phase(0);
    wr(RegCommand, 32'(1 << CmdBitPatternStart));
    pattern_accepts_after_write(2 * PatternUpsetWords);
    wait_x(sm_active(ActDepth) + 40);
    pattern_i2c_phase(1);
    wr(RegCommand, 32'(1 << CmdBitPatternStop));
    pattern_accepts_after_write(2 * PatternUpsetWords);
    wait_x(20);
    accept_ppm = 0;
    check(pattern_model_uncorrectable() > uncorrectable_base, "the double-error word was played");
    pattern_check_ecc_counters(corrected_base, uncorrectable_base, "after playback");
    rd(RegAlarm, v);
    check(v[AlarmEccCorrected] == 1'b1 && v[AlarmEccUncorrectable] == 1'b1, $sformatf(
          "ALARM %04x after playback, ECC bits expected set", v[15:0]));

    // read back: corrected, then as stored with bit 30 set
    pattern_readback(PatternLinkUpset, PatternSingleWord);
    pattern_readback(PatternLinkUpset, PatternDoubleWord);
    pattern_check_ecc_counters(corrected_base, uncorrectable_base, "after the read-back");
  endtask

  task automatic test_pattern();
    longint timed;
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

    pattern_upset_play(rng);
    wait_x(sm_active(ActDepth) + 40);

    $display(
        "[tb] pattern rows %0d, words %0d, starts %0d (%0d by test pulse), loops %0d, ends %0d, stops %0d",
        smp_stat(PatStatRows), smp_stat(PatStatWords), smp_stat(PatStatStarts), smp_stat(
        PatStatPulseStarts), smp_stat(PatStatLoops), smp_stat(PatStatEnds), smp_stat(PatStatStops));
    $display(
        "[tb] pattern register writes settled %0d (%0d timed exactly), frames and fragments that narrowed a timing %0d",
        smp_stat(PatStatSettled), smp_stat(PatStatTimed), smp_stat(PatStatPruned));
    $display(
        "[tb] pattern ECC: played corrected %0d, uncorrectable %0d, read corrected %0d, uncorrectable %0d",
        smp_stat(PatStatPlayCorrected), smp_stat(PatStatPlayUncorrectable), smp_stat(
        PatStatReadCorrected), smp_stat(PatStatReadUncorrectable));
    check(smp_stat(PatStatStarts) == 6 && smp_stat(PatStatPulseStarts) == 3,
          "three starts by test pulse and three by COMMAND");
    check(smp_stat(PatStatLoops) > 4 && smp_stat(PatStatEnds) == 1 && smp_stat(PatStatStops) == 4,
          "looping, one-shot end and four stops played");
    // every start, stop, pattern word and playback setting written over I2C: the fourteen words
    // loaded, the word rewritten during playback, the four words of the upset link, three starts, three
    // stops, the start with the stop, and three PATTERN_ENABLE and four PATTERN_CONTROL writes
    timed = 14 + 1 + PatternUpsetWords + 7 + 7;
    check(smp_stat(PatStatTimed) == timed, $sformatf(
          "%0d writes held to an exact take-effect crossing, expected %0d",
          smp_stat(
              PatStatTimed
          ),
          timed
          ));
  endtask
