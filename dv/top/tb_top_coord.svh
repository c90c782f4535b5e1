// coordinate conversion

localparam int CoordLinkFirst = 6;
// loaded by the carry from entry 255 of the first
localparam int CoordLinkSecond = 7;
// entries of the second table written over I2C by default, the rest through its macro model
localparam int CoordCarryEntries = 4;
localparam int CoordStepCrossings = 500;
// period of a stopped receive clock, a whole number of core periods so that its phase is kept
localparam longint CoordParkedPeriodPs = 4000 * CrossingPs;
localparam int CoordLinkRaw = 2;
localparam int CoordTables = NumLinks;
localparam int CoordMacroWords = 256;
localparam int CoordMacroBits = 32;
localparam int CoordCodeW = AngleW + CoordCheckW;
localparam int CoordEntries = NumLinks * CoordDepth;
localparam int CoordPatternWords = 4;
localparam int CoordCollisionWrites = 4;
localparam int CoordScrubMargin = 16;
localparam int CoordCounterCorrected = CounterBaseMonitor + MonCoordCorrected;
localparam int CoordCounterUncorrectable = CounterBaseMonitor + MonCoordUncorrectable;
localparam logic [31:0] CoordAddrIncrement = 32'h8000_0000;
localparam logic [31:0] CoordStatusLatched = 32'h8000_0000;

import "DPI-C" function void sm_coord_write(
  input int link,
  input int entry,
  input int unsigned angle,
  input longint w
);
import "DPI-C" function int sm_coord_scrub_predict(
  input longint w,
  output int link,
  output int entry
);

import "DPI-C" function void sm_coord_upset(
  input int link,
  input int entry,
  input int unsigned flips,
  input longint w
);
import "DPI-C" function int sm_coord_check_regs(
  input int unsigned addr_value,
  input int unsigned data_value
);
import "DPI-C" function int sm_coord_check(
  input longint w,
  input int unsigned corrected,
  input int unsigned uncorrectable,
  input int unsigned status
);

// angle history of every entry as the path should read it, newest last
longint coord_history_w[CoordEntries][$];
logic [AngleW-1:0] coord_history_angle[CoordEntries][$];

// enable mask history, from the first row each mask converts
longint coord_enable_w[$];
logic [NumLinks-1:0] coord_enable_mask[$];

// COORD_ADDR as the testbench wrote it
logic [LinkIdxW-1:0] coord_table = '0;
logic [CoordAddrW-1:0] coord_entry = '0;
bit coord_increment = 1'b0;

// macro model of each table, -1 until found
int coord_macro[CoordTables] = '{default: -1};

// pattern words that a link can play while coord_pattern_links has its bit set
logic [31:0] coord_pattern_words[NumLinks][$];
logic [NumLinks-1:0] coord_pattern_links = '0;

bit coord_checking = 1'b0;
longint coord_slots_converted = 0;
longint coord_slots_raw = 0;
longint coord_slots_unknown = 0;
longint coord_slot_failures = 0;

// the angle stored for an entry whose word had a double error, as the path gives it
localparam logic [AngleW-1:0] CoordReserved = 12'hFFF;

// expected table event counts and status since the last clear
int coord_expect_corrected = 0;
int coord_expect_uncorrectable = 0;
logic [31:0] coord_expect_status = '0;

// check column i is the i-th 6-bit value with three bits set, in ascending order
function automatic logic [CoordCheckW-1:0] coord_check_bits(input logic [AngleW-1:0] angle);
  logic [CoordCheckW-1:0] check_bits;
  int column;
  check_bits = '0;
  column = 0;
  for (int value = 0; value < (1 << CoordCheckW) && column < AngleW; value++) begin
    if ($countones(value) != 3) continue;
    if (angle[column]) check_bits ^= CoordCheckW'(value);
    column++;
  end
  return check_bits;
endfunction

function automatic logic [CoordMacroBits-1:0] coord_code_word(input logic [AngleW-1:0] angle);
  return CoordMacroBits'({coord_check_bits(angle), angle});
endfunction

function automatic logic [StubPositionW-1:0] coord_position(input logic [31:0] stub);
  return {stub[22:16], stub[14]};
endfunction

// {0, BC0, quality, angle, payload 13:0}
function automatic logic [31:0] coord_converted(input logic [31:0] stub,
                                                input logic [AngleW-1:0] angle);
  return {1'b0, stub[30], stub[26:23], angle, stub[13:0]};
endfunction

function automatic int coord_index(input int link, input int entry);
  return link * CoordDepth + entry;
endfunction

function automatic logic [NumLinks-1:0] coord_mask_at(input longint w);
  for (int i = coord_enable_w.size() - 1; i >= 0; i--)
  if (coord_enable_w[i] <= w) return coord_enable_mask[i];
  return '0;
endfunction

// the angle of an entry for the row of w; known is 0 before the entry was written
function automatic void coord_angle_at(input int link, input int entry, input longint w,
                                       output bit known, output logic [AngleW-1:0] angle);
  int key;
  key = coord_index(link, entry);
  known = 1'b0;
  angle = '0;
  for (int i = coord_history_w[key].size() - 1; i >= 0; i--) begin
    if (coord_history_w[key][i] <= w) begin
      known = 1'b1;
      angle = coord_history_angle[key][i];
      return;
    end
  end
endfunction

function automatic void coord_history_push(input int link, input int entry, input longint w,
                                           input logic [AngleW-1:0] angle);
  int key;
  key = coord_index(link, entry);
  coord_history_w[key].push_back(w);
  coord_history_angle[key].push_back(angle);
endfunction

// whether a converted slot stub fits the raw stub and the entry's angle in the row of w
function automatic bit coord_fits(input int link, input logic [31:0] raw, input logic [31:0] slot,
                                  input longint w, output bit known);
  logic [AngleW-1:0] angle;
  coord_angle_at(link, int'(coord_position(raw)), w, known, angle);
  return known && slot == coord_converted(raw, angle);
endfunction

function automatic void coord_slot_fail(input string what);
  coord_slot_failures++;
  check(0, what);
endfunction

// Every valid slot is checked for its format bit against the enable mask of its row, and against the
// model's aligned word where the model knows it. During playback a link's slot may also hold one of
// its pattern words.
function automatic void coord_check_frame(input longint w, input logic [FrameW-1:0] frame);
  logic [NumLinks-1:0] mask;
  logic [SlotW-1:0] slot;
  logic [31:0] stub, raw;
  int link, status;
  int unsigned row_stub;
  bit matched, known;
  mask = coord_mask_at(w);
  for (int i = 0; i < NumSlots; i++) begin
    slot = frame[SlotW*i+:SlotW];
    if (!slot[SlotW-1]) continue;
    link = int'(slot[StubW+:LinkIdxW]);
    stub = slot[StubW-1:0];
    if (stub[31] != !mask[link]) begin
      coord_slot_fail($sformatf(
                      "row %0d link %0d slot %0d stub %08x: bit 31 %0d with conversion %0s",
                      w,
                      link,
                      i,
                      stub,
                      stub[31],
                      mask[link] ? "on" : "off"
                      ));
      continue;
    end
    if (mask[link]) coord_slots_converted++;
    else coord_slots_raw++;

    matched = 1'b0;
    known = 1'b0;
    status = sm_row_status(w, link, row_stub);
    if (status == int'(StatusValid)) begin
      raw = row_stub;
      if (mask[link]) matched = coord_fits(link, raw, stub, w, known);
      else matched = stub == {1'b1, raw[30:0]};
      if (!mask[link]) known = 1'b1;
    end
    if (!matched && coord_pattern_links[link]) begin
      foreach (coord_pattern_words[link][k]) begin
        bit word_known;
        raw = coord_pattern_words[link][k];
        if (mask[link]) begin
          if (coord_fits(link, raw, stub, w, word_known)) matched = 1'b1;
          known |= word_known;
        end else begin
          if (stub == {1'b1, raw[30:0]}) matched = 1'b1;
          known = 1'b1;
        end
      end
    end
    if (matched) continue;
    if (!known || (status != int'(StatusValid) && !coord_pattern_links[link])) begin
      coord_slots_unknown++;
      continue;
    end
    coord_slot_fail($sformatf(
                    "row %0d link %0d slot %0d stub %08x, aligned word %08x (status %0d), conversion %0s",
                    w,
                    link,
                    i,
                    stub,
                    row_stub,
                    status,
                    mask[link] ? "on" : "off"
                    ));
  end
endfunction

always @(negedge clk_core) begin
  if (coord_checking && rst_core_n && trig_strobe) coord_check_frame(w_now - 1, trig_frame);
end

// slow-control access

// The history is written when the last data bit is sampled, because the frame of the row of S is
// checked before the I2C stop condition ends.
task automatic coord_set_enable(input logic [NumLinks-1:0] mask);
  fork
    begin
      @(u_i2c.write_sampled);
      coord_enable_w.push_back(u_i2c.write_sampled_w + 1);
      coord_enable_mask.push_back(mask);
    end
  join_none
  wr(RegCoordEnable, 32'(mask));
  $display("[tb] COORD_ENABLE %04x converts from the row of crossing %0d", mask,
           u_i2c.write_sampled_w + 1);
endtask

task automatic coord_set_addr(input int link, input int entry, input bit increment);
  wr(RegCoordAddr, (increment ? CoordAddrIncrement : 32'h0) | 32'((link << CoordAddrW) | entry));
  coord_table = LinkIdxW'(link);
  coord_entry = CoordAddrW'(entry);
  coord_increment = increment;
endtask

function automatic void coord_step();
  if (!coord_increment) return;
  if (coord_entry == CoordAddrW'(CoordDepth - 1)) coord_table++;
  coord_entry++;
endfunction

// a write of COORD_DATA at the address in force; the entry holds it from the row of S on
task automatic coord_write(input logic [AngleW-1:0] angle);
  int link, entry;
  link  = int'(coord_table);
  entry = int'(coord_entry);
  fork
    begin
      @(u_i2c.write_sampled);
      coord_history_push(link, entry, u_i2c.write_sampled_w + 1, angle);
    end
  join_none
  wr(RegCoordData, 32'(angle));
  coord_step();
endtask

function automatic logic [AngleW-1:0] coord_random_angle(inout int unsigned rng);
  logic [AngleW-1:0] angle;
  // the reserved value marks an uncorrectable entry, so it is never loaded
  angle = AngleW'(xorshift(rng) % ((1 << AngleW) - 1));
  return angle;
endfunction

// count entries from entry 0 of the table first on, in one auto-increment run
task automatic coord_load(input int first, input int count, inout int unsigned rng);
  coord_set_addr(first, 0, 1'b1);
  for (int i = 0; i < count; i++) coord_write(coord_random_angle(rng));
endtask

// COORD_ADDR and COORD_DATA read together after a write of the address
task automatic coord_readback(input int link, input int entry, input logic [AngleW-1:0] angle,
                              input bit double_error, input string when);
  logic [31:0] d[];
  bit ok;
  longint cap;
  coord_set_addr(link, entry, 1'b0);
  u_i2c.reg_read(RegCoordAddr, 2, d, ok, cap);
  check(ok, "I2C read of COORD_ADDR and COORD_DATA acknowledged");
  if (!ok) return;
  check(d[0] == ((32'(double_error) << 30) | 32'((link << CoordAddrW) | entry)), $sformatf(
        "COORD_ADDR %08x for table %0d entry %0d %s, bit 30 expected %0d",
        d[0],
        link,
        entry,
        when,
        double_error
        ));
  check(d[1] == 32'(angle), $sformatf(
        "table %0d entry %0d read back as %08x %s, expected %03x", link, entry, d[1], when, angle));
  void'(sm_coord_check_regs(d[0], d[1]));
endtask

// with strict_alarm clear, another memory may have set the ECC alarm bits too
task automatic coord_expect_registers(input string when, input bit strict_alarm = 1'b1);
  logic [31:0] v, corrected, uncorrectable, status;
  bit set_corrected, set_uncorrectable;
  rd_counter(CoordCounterCorrected, corrected);
  check(corrected == 32'(coord_expect_corrected), $sformatf(
        "table corrected count %0d %s, expected %0d", corrected, when, coord_expect_corrected));
  rd_counter(CoordCounterUncorrectable, uncorrectable);
  check(uncorrectable == 32'(coord_expect_uncorrectable), $sformatf(
        "table uncorrectable count %0d %s, expected %0d",
        uncorrectable,
        when,
        coord_expect_uncorrectable
        ));
  rd(RegAlarm, v);
  set_corrected = coord_expect_corrected > 0;
  set_uncorrectable = coord_expect_uncorrectable > 0;
  if (strict_alarm)
    check(v[AlarmEccCorrected] == set_corrected && v[AlarmEccUncorrectable] == set_uncorrectable,
          $sformatf("ALARM %05x %s, ECC bits expected %0d and %0d", v[AlarmW-1:0], when,
                    set_corrected, set_uncorrectable));
  else
    check((v[AlarmEccCorrected] || !set_corrected) && (v[AlarmEccUncorrectable] || !set_uncorrectable),
          $sformatf("ALARM %05x %s, ECC bits expected at least %0d and %0d", v[AlarmW-1:0], when,
                    set_corrected, set_uncorrectable));
  rd(RegCoordStatus, status);
  $display("[tb] table counters %0d and %0d, COORD_STATUS %08x %s (expected %0d, %0d, %08x)",
           corrected, uncorrectable, status, when, coord_expect_corrected,
           coord_expect_uncorrectable, coord_expect_status);
  check(status == coord_expect_status, $sformatf(
        "COORD_STATUS %08x %s, expected %08x", status, when, coord_expect_status));
  void'(sm_coord_check(w_now, corrected, uncorrectable, status));
endtask

task automatic coord_clear_events();
  wr(RegCounterClear, 32'(CoordCounterCorrected));
  wr(RegCounterClear, 32'(CoordCounterUncorrectable));
  wr(RegAlarm, 32'((1 << AlarmEccCorrected) | (1 << AlarmEccUncorrectable)), 1'b0);
  wr(RegCoordStatus, CoordStatusLatched);
  coord_expect_corrected = 0;
  coord_expect_uncorrectable = 0;
  coord_expect_status = '0;
endtask

// macro models

// The tables are the only 256 x 32 macros. Each loaded table is told apart by the entries written
// so far, which must hold the code words of their angles with the upper bits 0.
task automatic coord_find_macros(input int loaded[$]);
  logic [63:0] image[];
  bit known, same;
  logic [AngleW-1:0] angle;
  int candidates, compared;
  candidates = 0;
  foreach (sey_sram_model_pkg::paths[i]) begin
    if (sey_sram_model_pkg::words[i] != CoordMacroWords ||
        sey_sram_model_pkg::bits[i] != CoordMacroBits)
      continue;
    candidates++;
    sey_sram_model_pkg::dump(i, image);
    foreach (loaded[j]) begin
      same = 1'b1;
      compared = 0;
      for (int e = 0; e < CoordDepth && same; e++) begin
        coord_angle_at(loaded[j], e, w_now, known, angle);
        if (!known) continue;
        compared++;
        same = image[e][CoordMacroBits-1:0] == coord_code_word(angle);
      end
      if (same && compared > 0) begin
        check(coord_macro[loaded[j]] < 0, $sformatf(
              "table %0d found in one macro only (%s)", loaded[j], sey_sram_model_pkg::paths[i]));
        coord_macro[loaded[j]] = i;
      end
    end
  end
  $display("[tb] %0d macros of 256 x 32 registered", candidates);
  check(candidates == CoordTables, $sformatf(
        "%0d table macros of 256 x 32, expected %0d", candidates, CoordTables));
  foreach (loaded[j])
  check(coord_macro[loaded[j]] >= 0, $sformatf(
        "table %0d found as the code words of its angles in one macro", loaded[j]));
endtask

// the entries of a table never written, through its macro model within the first cycle of one
// crossing, as coord_fill_all does
task automatic coord_fill_rest(input int link, inout int unsigned rng);
  logic [63:0] image[];
  logic [AngleW-1:0] angle;
  logic [CoordMacroBits-1:0] wanted;
  bit known;
  int filled, flips;
  longint w;
  if (coord_macro[link] < 0) return;
  filled = 0;
  flips = 0;
  coord_first_cycle();
  w = w_now;
  sey_sram_model_pkg::dump(coord_macro[link], image);
  for (int e = 0; e < CoordDepth; e++) begin
    coord_angle_at(link, e, w, known, angle);
    if (known) continue;
    angle  = coord_random_angle(rng);
    wanted = coord_code_word(angle);
    for (int b = 0; b < CoordMacroBits; b++) begin
      if (image[e][b] == wanted[b]) continue;
      sey_sram_model_pkg::flip(coord_macro[link], e, b);
      flips++;
    end
    #1;
    coord_history_push(link, e, w, angle);
    sm_coord_write(link, e, 32'(angle), w);
    filled++;
  end
  $display("[tb] table %0d: %0d entries filled through its macro model in crossing %0d, %0d flips",
           link, filled, w, flips);
endtask

// a macro of a table that was never loaded
function automatic int coord_unloaded_macro();
  bit used;
  foreach (sey_sram_model_pkg::paths[i]) begin
    if (sey_sram_model_pkg::words[i] != CoordMacroWords ||
        sey_sram_model_pkg::bits[i] != CoordMacroBits)
      continue;
    used = 1'b0;
    foreach (coord_macro[n]) used |= coord_macro[n] == i;
    if (!used) return i;
  end
  return -1;
endfunction

// the negedge in the first cycle of a crossing, after the row edge of the crossing before and ahead of
// every table access of this one
task automatic coord_first_cycle();
  do @(negedge clk_core); while (!(longint'($time) > t_now_crossing &&
                                   longint'($time) < t_now_crossing + CorePeriodPs));
endtask

// Every read from the crossing of the upset on sees it. A single error leaves the path's angle
// unchanged, and a double error gives the reserved angle.
task automatic coord_upset(input int link, input int entry, input int first, input int second);
  bit known;
  logic [AngleW-1:0] angle;
  logic [CoordCodeW-1:0] flips;
  // The bits flip after the free edge of the crossing, so an upset of the entry that the scrubber
  // reads at that edge would be found a pass later than the model expects. It waits a crossing.
  forever begin
    int scrub_link, scrub_entry;
    coord_first_cycle();
    if (sm_coord_scrub_predict(w_now, scrub_link, scrub_entry) == 0 || scrub_link != link ||
        scrub_entry != entry)
      break;
  end
  coord_angle_at(link, entry, w_now, known, angle);
  flips = CoordCodeW'(1) << first;
  if (second >= 0) flips |= CoordCodeW'(1) << second;
  sey_sram_model_pkg::flip(coord_macro[link], entry, first);
  if (second >= 0) sey_sram_model_pkg::flip(coord_macro[link], entry, second);
  if (second >= 0) coord_history_push(link, entry, w_now, CoordReserved);
  sm_coord_upset(link, entry, 32'(flips), w_now);
  $display("[tb] table %0d entry %0d (angle %03x): bit %0d%s flipped in crossing %0d", link, entry,
           angle, first, second >= 0 ? $sformatf(" and bit %0d", second) : "", w_now);
endtask

// the word in the macro: the clean code word of the angle once the scrubber has written the entry
// back, and still another word where no scrubber has read it
task automatic coord_expect_stored(input int link, input int entry, input logic [AngleW-1:0] angle,
                                   input bit repaired, input string when);
  logic [63:0] image[];
  logic [CoordMacroBits-1:0] stored;
  sey_sram_model_pkg::dump(coord_macro[link], image);
  stored = image[entry][CoordMacroBits-1:0];
  if (repaired)
    check(stored == coord_code_word(angle), $sformatf(
          "table %0d entry %0d holds %08x %s, expected the code word %08x of angle %03x",
          link,
          entry,
          stored,
          when,
          coord_code_word(angle),
          angle
          ));
  else
    check(stored != coord_code_word(angle), $sformatf(
          "table %0d entry %0d holds the clean code word %08x %s, though no scrubber read it",
          link,
          entry,
          stored,
          when
          ));
endtask

// the scrubber's bound with k tables enabled, with no slow-control access meanwhile
task automatic coord_wait_scrub_pass(input int tables);
  $display("[tb] waiting one scrub pass of %0d tables from crossing %0d", tables, w_now);
  wait_x(longint'(CoordDepth * tables + CoordScrubMargin));
endtask

// pattern words

task automatic coord_pattern_load(input int link, input int count, inout int unsigned rng);
  logic [31:0] word;
  coord_pattern_words[link].delete();
  wr(RegPatternAddr, 32'h8000_0000 | 32'(link << 8));
  for (int i = 0; i < count; i++) begin
    word = xorshift(rng);
    // valid with quality 15, so that every row of playback shows the word, bit 31 alternating
    word[27:23] = 5'b1_1111;
    word[31] = i % 2 == 1;
    wr(RegPatternData, word);
    coord_pattern_words[link].push_back(word);
  end
endtask

// a word's entry rewritten in crossings of playback that read it, the edges first seen in phase 0 and 1
task automatic coord_collide(inout int unsigned rng);
  logic [AngleW-1:0] angle;
  int entry;
  entry = int'(coord_position(coord_pattern_words[CoordLinkFirst][0]));
  $display("[tb] table %0d entry %0d rewritten while playback reads it in every row",
           CoordLinkFirst, entry);
  coord_set_addr(CoordLinkFirst, entry, 1'b0);
  for (int i = 0; i < CoordCollisionWrites; i++) begin
    pattern_i2c_phase(i % 2);
    angle = coord_random_angle(rng);
    coord_write(angle);
    pattern_accepts_over(u_i2c.write_sampled_w - 1, u_i2c.write_sampled_w + 3);
    wait_x(8);
  end
endtask

task automatic coord_report();
  $display("[tb] slots checked: %0d converted, %0d raw, %0d not known to the model, %0d failed",
           coord_slots_converted, coord_slots_raw, coord_slots_unknown, coord_slot_failures);
endtask

// upsets of enabled and disabled tables, each followed by a scrub pass
task automatic coord_upsets(inout int unsigned rng);
  int single_enabled, double_enabled, single_disabled, double_disabled, other;
  int data_bit, check_first, check_second, bit_index;
  logic [31:0] word;
  bit known;
  logic [AngleW-1:0] angle_single, angle_double;

  single_enabled = int'(xorshift(rng) % CoordDepth);
  double_enabled = (single_enabled + 1 + int'(xorshift(rng) % (CoordDepth - 1))) % CoordDepth;
  single_disabled = int'(xorshift(rng) % CoordDepth);
  double_disabled = (single_disabled + 1 + int'(xorshift(rng) % (CoordDepth - 1))) % CoordDepth;
  check_first = AngleW + int'(xorshift(rng) % CoordCheckW);
  check_second = AngleW + (check_first - AngleW + 1 + int'(xorshift(rng) % (CoordCheckW - 1))) %
      CoordCheckW;

  // the first table alone enabled, the second loaded but disabled
  coord_set_enable(NumLinks'(1 << CoordLinkFirst));
  wait_x(8);
  coord_clear_events();

  bit_index = int'(xorshift(rng) % CoordCodeW);
  coord_upset(CoordLinkFirst, single_enabled, bit_index, -1);
  data_bit = int'(xorshift(rng) % AngleW);
  coord_upset(CoordLinkFirst, double_enabled, data_bit, check_first);
  bit_index = int'(xorshift(rng) % CoordCodeW);
  coord_upset(CoordLinkSecond, single_disabled, bit_index, -1);
  coord_angle_at(CoordLinkSecond, double_disabled, w_now, known, angle_double);
  coord_upset(CoordLinkSecond, double_disabled, check_first, check_second);
  other = coord_unloaded_macro();
  check(other >= 0, "a table macro that was never loaded");
  if (other >= 0) begin
    sey_sram_model_pkg::flip(other, int'(xorshift(rng) % CoordDepth), int'(xorshift(rng) % CoordCodeW));
    sey_sram_model_pkg::flip(other, int'(xorshift(rng) % CoordDepth), check_first);
    sey_sram_model_pkg::flip(other, int'(xorshift(rng) % CoordDepth), check_second);
    $display("[tb] three bits flipped in %s, a table never loaded or enabled",
             sey_sram_model_pkg::paths[other]);
  end
  coord_wait_scrub_pass(1);
  coord_expect_corrected = 1;
  coord_expect_uncorrectable = 1;
  coord_expect_status = CoordStatusLatched | 32'((CoordLinkFirst << CoordAddrW) | double_enabled);
  coord_expect_registers("after a scrub pass of the first table");
  coord_angle_at(CoordLinkFirst, single_enabled, w_now, known, angle_single);
  coord_expect_stored(CoordLinkFirst, single_enabled, angle_single, 1'b1, "after a scrub pass");
  coord_expect_stored(CoordLinkFirst, double_enabled, CoordReserved, 1'b1, "after a scrub pass");
  coord_angle_at(CoordLinkSecond, single_disabled, w_now, known, angle_single);
  coord_expect_stored(CoordLinkSecond, single_disabled, angle_single, 1'b0, "while disabled");
  coord_expect_stored(CoordLinkSecond, double_disabled, angle_double, 1'b0, "while disabled");

  // read-back corrects a single error and returns a double error as stored; neither counts
  coord_angle_at(CoordLinkFirst, single_enabled, w_now, known, angle_single);
  coord_readback(CoordLinkFirst, single_enabled, angle_single, 1'b0, "after its write-back");
  coord_readback(CoordLinkFirst, double_enabled, CoordReserved, 1'b0, "after the scrubber");
  coord_angle_at(CoordLinkSecond, single_disabled, w_now, known, angle_single);
  coord_readback(CoordLinkSecond, single_disabled, angle_single, 1'b0, "in a disabled table");
  coord_readback(CoordLinkSecond, double_disabled, angle_double, 1'b1, "in a disabled table");
  coord_expect_registers("after the read-backs");

  // status cleared by writing bit 31, then the entry rewritten by software
  wr(RegCoordStatus, CoordStatusLatched);
  coord_expect_status = '0;
  rd(RegCoordStatus, word);
  check(word == coord_expect_status, $sformatf("COORD_STATUS %08x after the clear", word));
  coord_set_addr(CoordLinkFirst, double_enabled, 1'b0);
  coord_write(coord_random_angle(rng));

  // both tables enabled: the second table's upsets are found by the next pass
  coord_set_enable(NumLinks'((1 << CoordLinkFirst) | (1 << CoordLinkSecond)));
  coord_wait_scrub_pass(2);
  coord_expect_corrected = 2;
  coord_expect_uncorrectable = 2;
  coord_expect_status = CoordStatusLatched | 32'((CoordLinkSecond << CoordAddrW) | double_disabled);
  coord_expect_registers("after a scrub pass of both tables");
  coord_expect_stored(CoordLinkSecond, single_disabled, angle_single, 1'b1, "after a scrub pass");
  coord_expect_stored(CoordLinkSecond, double_disabled, CoordReserved, 1'b1, "after a scrub pass");
  wr(RegCoordStatus, CoordStatusLatched);
  coord_expect_status = '0;
  coord_set_addr(CoordLinkSecond, double_disabled, 1'b0);
  coord_write(coord_random_angle(rng));
  coord_expect_registers("at the end of the upsets");
endtask

// a core reset with conversion on: every slot raw after it, the enable and status cleared, the
// tables kept
task automatic coord_core_reset();
  logic [31:0] v;
  accept_ppm = 0;
  wait_x(20);
  $display("[tb] core reset with conversion on, crossing %0d", w_now);
  core_reset_assert();
  coord_enable_w.push_back(w_now);
  coord_enable_mask.push_back('0);
  repeat (20) @(negedge clk_core);
  core_reset_release();
  rd(RegCoordEnable, v);
  check(v == 32'h0, $sformatf("COORD_ENABLE %08x after the core reset", v));
  rd(RegCoordStatus, v);
  check(v == 32'h0, $sformatf("COORD_STATUS %08x after the core reset", v));
  align_and_handover(w_release);
  wait_x(sm_active(ActDepth) + 16);
  accept_ppm = 25000;
  wait_x(CoordStepCrossings);
  check(coord_mask_at(w_now) == '0, "conversion off after the core reset");
endtask

// Power-up with every receiver held in reset and its clock stopped once the reset is clocked in. A
// stopped clock is also given a long period, because its driver would otherwise wake at every half
// period and the core domain would no longer run alone through the I2C load.
task automatic coord_power_up_held();
  rst_core_n = 1'b0;
  rx_rst_n   = '0;
  sm_core_reset(0, 0);
  run = 1;
  repeat (40) @(negedge clk_core);
  for (int n = 0; n < NumLinks; n++) begin
    link_clk_stop[n]  = 1'b1;
    link_period_ps[n] = CoordParkedPeriodPs;
  end
  repeat (20) @(negedge clk_core);
  core_reset_release();
endtask

// the clocks back once every driver has taken the normal period, then the receivers out of reset
// as in power_up, and the first alignment
task automatic coord_release_links();
  longint w_start;
  for (int n = 0; n < NumLinks; n++) link_period_ps[n] = 0;
  wait_x(CoordParkedPeriodPs / CrossingPs + 8);
  for (int n = 0; n < NumLinks; n++) link_clk_stop[n] = 1'b0;
  repeat (40) @(negedge clk_core);
  w_start = w_now;
  for (int n = 0; n < NumLinks; n++) begin
    @(negedge rx_clk[n]);
    rx_rst_n[n] = 1'b1;
  end
  repeat (20) @(negedge clk_core);
  $display("[tb] receivers started in crossing %0d", w_start);
  align_and_handover(w_start);
endtask

// The first table and the first entries of the second are loaded over I2C in one auto-increment
// run, so that the address carries from entry 255 of the first into the second. The rest of the
// second is filled through its macro model. The plusarg coord_i2c_entries sets the entries written
// over I2C, 512 for both tables whole. The receivers are held in reset through the load (see
// coord_power_up_held).
task automatic test_coord();
  int unsigned rng;
  int unsigned seed;
  int i2c_entries;
  int loaded[$];
  logic [31:0] word;
  longint converted_before;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("coord_i2c_entries=%d", i2c_entries))
    i2c_entries = CoordDepth + CoordCarryEntries;
  rng = seed * 32'h6C8E_9CF5 + 32'h3C6E_F372;
  check(i2c_entries > CoordDepth && i2c_entries <= 2 * CoordDepth, $sformatf(
        "%0d entries loaded over I2C, which must reach the second table and stay within it",
        i2c_entries));
  if (i2c_entries <= CoordDepth || i2c_entries > 2 * CoordDepth) return;
  // an I2C write takes about 4,600 core cycles
  watchdog_limit = 1_500_000 + 5_000 * i2c_entries;
  coord_power_up_held();

  coord_load(CoordLinkFirst, i2c_entries, rng);
  rd(RegCoordAddr, word);
  // bit 30 is left out, because the last step read an entry never written
  word[30] = 1'b0;
  check(word == (CoordAddrIncrement | 32'(((CoordLinkFirst * CoordDepth + i2c_entries) / CoordDepth
                                           << CoordAddrW) | (i2c_entries % CoordDepth))),
        $sformatf("COORD_ADDR %08x after %0d entries loaded from table %0d", word, i2c_entries,
                  CoordLinkFirst));
  loaded = '{CoordLinkFirst, CoordLinkSecond};
  coord_find_macros(loaded);
  coord_fill_rest(CoordLinkSecond, rng);
  foreach (loaded[j]) begin
    for (int k = 0; k < 3; k++) begin
      bit known;
      logic [AngleW-1:0] angle;
      int entry;
      entry = k == 0 ? 0 : k == 1 ? CoordDepth - 1 : int'(xorshift(rng) % CoordDepth);
      coord_angle_at(loaded[j], entry, w_now, known, angle);
      coord_readback(loaded[j], entry, angle, 1'b0, "after the load");
    end
  end
  coord_release_links();
  coord_checking = 1'b1;
  tready_low_pct = 10;

  // random traffic, the enable changed mid-run
  wait_x(sm_active(ActDepth) + 16);
  accept_ppm = 25000;
  coord_set_enable(NumLinks'(1 << CoordLinkFirst));
  wait_x(CoordStepCrossings);
  coord_set_enable(NumLinks'((1 << CoordLinkFirst) | (1 << CoordLinkSecond)));
  wait_x(CoordStepCrossings);
  coord_set_enable(NumLinks'(1 << CoordLinkSecond));
  wait_x(CoordStepCrossings);
  converted_before = coord_slots_converted;

  // playback of words with bit 31 0 and 1 on a converted and a raw link, then the first word alone
  // while its entry is rewritten
  coord_set_enable(NumLinks'(1 << CoordLinkFirst));
  coord_pattern_load(CoordLinkFirst, CoordPatternWords, rng);
  coord_pattern_load(CoordLinkRaw, CoordPatternWords, rng);
  coord_pattern_links = NumLinks'((1 << CoordLinkFirst) | (1 << CoordLinkRaw));
  wr(RegPatternEnable, 32'((1 << CoordLinkFirst) | (1 << CoordLinkRaw)));
  wr(RegPatternControl, 32'h0000_0100 | 32'(CoordPatternWords - 1));
  wr(RegCommand, 32'(1 << CmdBitPatternStart));
  pattern_accepts_after_write(3 * CoordPatternWords);
  wait_x(200);
  wr(RegCommand, 32'(1 << CmdBitPatternStop));
  pattern_accepts_after_write(2 * CoordPatternWords);
  wait_x(40);
  wr(RegPatternControl, 32'h0000_0100);
  wr(RegCommand, 32'(1 << CmdBitPatternStart));
  pattern_accepts_after_write(4);
  wait_x(40);
  coord_collide(rng);
  wr(RegCommand, 32'(1 << CmdBitPatternStop));
  pattern_accepts_after_write(4);
  wait_x(40);
  wr(RegPatternEnable, 32'h0);
  wait_x(40);
  coord_pattern_links = '0;
  check(coord_slots_converted > converted_before, "converted slots during playback");

  // upsets with the traffic running
  coord_upsets(rng);
  wait_x(CoordStepCrossings);

  coord_set_enable(NumLinks'((1 << CoordLinkFirst) | (1 << CoordLinkSecond)));
  wait_x(CoordStepCrossings);
  coord_core_reset();

  // the tables kept their contents over the reset
  coord_set_enable(NumLinks'(1 << CoordLinkSecond));
  converted_before = coord_slots_converted;
  wait_x(CoordStepCrossings);
  check(coord_slots_converted > converted_before, "converted slots after the core reset");
  accept_ppm = 0;
  coord_report();
  check(coord_slots_converted > 1000 && coord_slots_raw > 1000, $sformatf(
        "%0d converted and %0d raw slots checked", coord_slots_converted, coord_slots_raw));
endtask

// Every table is filled through the macro models, because 4,096 I2C writes would take about nine
// million crossings. Entry 0 of each table is written over I2C first, so that each macro is told apart
// by its contents. The fill is made within the first cycle of a crossing (4,080 ps) and given to the
// model as writes of that crossing.
task automatic coord_fill_all(inout int unsigned rng);
  logic [63:0] image[];
  logic [AngleW-1:0] first_angle[NumLinks];
  logic [AngleW-1:0] angle;
  logic [CoordMacroBits-1:0] wanted;
  int flips, found;
  longint w;
  // 32 I2C writes of about 2,300 crossings each and four read-backs of about 6,600
  watchdog_limit += 300_000;

  for (int n = 0; n < NumLinks; n++) begin
    // entry 0 angles differ from table to table
    first_angle[n] = AngleW'(n * 97 + 5);
    coord_set_addr(n, 0, 1'b0);
    coord_write(first_angle[n]);
  end
  found = 0;
  foreach (sey_sram_model_pkg::paths[i]) begin
    if (sey_sram_model_pkg::words[i] != CoordMacroWords ||
        sey_sram_model_pkg::bits[i] != CoordMacroBits)
      continue;
    sey_sram_model_pkg::dump(i, image);
    for (int n = 0; n < NumLinks; n++) begin
      if (image[0][CoordMacroBits-1:0] != coord_code_word(first_angle[n])) continue;
      check(coord_macro[n] < 0, $sformatf("entry 0 of table %0d found in one macro only", n));
      coord_macro[n] = i;
      found++;
    end
  end
  check(found == NumLinks, $sformatf("%0d of %0d tables found by their entry 0", found, NumLinks));
  if (found != NumLinks) return;

  flips = 0;
  coord_first_cycle();
  w = w_now;
  for (int n = 0; n < NumLinks; n++) begin
    sey_sram_model_pkg::dump(coord_macro[n], image);
    for (int e = 1; e < CoordDepth; e++) begin
      angle  = coord_random_angle(rng);
      wanted = coord_code_word(angle);
      for (int b = 0; b < CoordMacroBits; b++) begin
        if (image[e][b] == wanted[b]) continue;
        sey_sram_model_pkg::flip(coord_macro[n], e, b);
        flips++;
      end
      // one time step per entry, because Verilator bounds the requests served in one step
      #1;
      coord_history_push(n, e, w, angle);
      sm_coord_write(n, e, 32'(angle), w);
    end
  end
  $display("[tb] %0d tables filled through their macro models in crossing %0d, %0d bits flipped",
           NumLinks, w, flips);
  for (int n = 0; n < NumLinks; n += 5) begin
    bit known;
    int entry;
    entry = 1 + int'(xorshift(rng) % (CoordDepth - 1));
    coord_angle_at(n, entry, w_now, known, angle);
    coord_readback(n, entry, angle, 1'b0, "after the fill");
  end
endtask

// one latency step again with conversion on for every link; every figure must equal the one just
// measured with it off
task automatic coord_latency_step(input int step, input real mn_off[NumLinks],
                                  input real mx_off[NumLinks]);
  real mn[NumLinks], mx[NumLinks];
  longint converted_before;
  coord_set_enable('1);
  wait_x(8);
  converted_before = coord_slots_converted;
  sm_latency_reset();
  wait_x(400);
  latency_report($sformatf("step %0d, conversion on", step), 1'b1, LatencyLimit, mn, mx);
  check(coord_slots_converted - converted_before > 1000, $sformatf(
        "step %0d: %0d converted slots", step, coord_slots_converted - converted_before));
  for (int n = 0; n < NumLinks; n++)
    check(mn[n] == mn_off[n] && mx[n] == mx_off[n], $sformatf(
          "step %0d: link %0d latency %.4f to %.4f with conversion on, %.4f to %.4f off",
          step,
          n,
          mn[n],
          mx[n],
          mn_off[n],
          mx_off[n]
          ));
  coord_set_enable('0);
  wait_x(8);
endtask
