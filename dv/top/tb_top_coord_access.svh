// coordinate table access through slow control

localparam int AccessCarryTable = 3;
localparam int AccessWrapTable = CoordTables - 1;
// filled through its macro model and the only table ever enabled
localparam int AccessScrubTable = AccessCarryTable + 1;
localparam int AccessDoubleTable = 0;
localparam int AccessRunFirst = CoordDepth - 2;
localparam int AccessRunLength = 4;
localparam int AccessTrafficWrites = 4;
localparam longint AccessRowsBefore = 2;
localparam longint AccessRowsAfter = 3;
localparam int AccessRxLink = 9;
localparam int AccessRxResetCycles = 40;
localparam int AccessCoreResetCycles = 40;
localparam int AccessRegisters = 4;
localparam logic [31:0] AccessReadError = 32'h4000_0000;

import "DPI-C" function int sm_coord_read(
  input int link,
  input int entry,
  input longint w,
  output int unsigned data,
  output int double_error,
  output int unsigned data_alt,
  output int double_alt
);
import "DPI-C" function void sm_coord_data_read(input longint w);
import "DPI-C" function int unsigned sm_coord_addr_reg();
import "DPI-C" function int unsigned sm_coord_slot_stub(
  input longint w,
  input int link,
  input int unsigned stub,
  output int unsigned known
);

// slot stub of the watched link in each row that showed it
int access_watch_link = -1;
logic [31:0] access_slot[longint];

function automatic void access_capture(input longint w, input logic [FrameW-1:0] frame);
  for (int i = 0; i < NumSlots; i++)
  if (frame[SlotW*i+SlotW-1] && int'(frame[SlotW*i+StubW+:LinkIdxW]) == access_watch_link)
    access_slot[w] = frame[SlotW*i+:StubW];
endfunction

always @(negedge clk_core) begin
  if (access_watch_link >= 0 && rst_core_n && trig_strobe) access_capture(w_now - 1, trig_frame);
end

function automatic logic [31:0] access_addr_value();
  return (coord_increment ? CoordAddrIncrement : 32'h0) |
      32'((int'(coord_table) << CoordAddrW) | int'(coord_entry));
endfunction

function automatic logic [AngleW-1:0] access_angle(input int link, input int entry);
  logic [AngleW-1:0] angle;
  bit known;
  coord_angle_at(link, entry, w_now, known, angle);
  check(known, $sformatf("table %0d entry %0d written before it is used", link, entry));
  return angle;
endfunction

// a read of COORD_DATA or a read-back against the model's entry, either outcome where it allows two
function automatic void access_model_read(input int link, input int entry, input longint w,
                                          input logic [31:0] data, input bit double_error,
                                          input string when);
  int unsigned model_data, model_alt;
  int flag, flag_alt, outcome;
  bit matched;
  outcome = sm_coord_read(link, entry, w, model_data, flag, model_alt, flag_alt);
  matched = (data == model_data && int'(double_error) == flag) ||
      (data == model_alt && int'(double_error) == flag_alt);
  check(outcome != 0 && matched, $sformatf(
        "table %0d entry %0d %s: %03x with bit 30 %0d, model %03x with %0d or %03x with %0d",
        link,
        entry,
        when,
        data,
        double_error,
        model_data,
        flag,
        model_alt,
        flag_alt
        ));
endfunction

// one COORD_DATA read, which moves the address when bit 31 is set
task automatic access_data_read(input logic [AngleW-1:0] angle, input string when);
  logic [31:0] d[];
  bit ok;
  longint cap;
  int link, entry;
  link  = int'(coord_table);
  entry = int'(coord_entry);
  // The move is given to the model as the read starts, because a later report would stop the
  // model from following the scrubber.
  if (coord_increment)
    fork
      begin
        @(u_i2c.rsp_w_capture);
        sm_coord_data_read(u_i2c.rsp_w_capture);
      end
    join_none
  u_i2c.reg_read(RegCoordData, 1, d, ok, cap);
  check(ok, "I2C read of COORD_DATA acknowledged");
  if (!ok) return;
  check(d[0] == 32'(angle), $sformatf(
        "COORD_DATA %08x from table %0d entry %0d %s, expected %03x", d[0], link, entry, when, angle
        ));
  access_model_read(link, entry, cap, d[0], 1'b0, when);
  coord_step();
endtask

// bit 30 is left out where the entry read is one never written
task automatic access_expect_addr(input bit any_error, input string when);
  logic [31:0] v;
  rd(RegCoordAddr, v);
  if (any_error) v[30] = 1'b0;
  check(v == access_addr_value(), $sformatf(
        "COORD_ADDR %08x %s, expected %08x", v, when, access_addr_value()));
  check((v & ~AccessReadError) == sm_coord_addr_reg(), $sformatf(
        "COORD_ADDR %08x %s, model %08x", v, when, sm_coord_addr_reg()));
endtask

// COORD_ADDR and COORD_DATA together after a write of COORD_DATA
task automatic access_expect_written(input logic [AngleW-1:0] angle, input string when);
  logic [31:0] d[];
  bit ok;
  longint cap;
  u_i2c.reg_read(RegCoordAddr, 2, d, ok, cap);
  check(ok, "I2C read of COORD_ADDR and COORD_DATA acknowledged");
  if (!ok) return;
  check(d[0] == access_addr_value(), $sformatf(
        "COORD_ADDR %08x %s, expected %08x with bit 30 clear", d[0], when, access_addr_value()));
  check(d[1] == 32'(angle), $sformatf(
        "COORD_DATA %08x %s, expected the written angle %03x", d[1], when, angle));
  void'(sm_coord_check_regs(d[0], d[1]));
endtask

// the four coordinate registers in one burst
task automatic access_expect_registers(input logic [31:0] enable, input logic [31:0] status,
                                       input bit written, input logic [AngleW-1:0] data,
                                       input string when);
  logic [31:0] d[];
  bit ok;
  longint cap;
  u_i2c.reg_read(RegCoordEnable, AccessRegisters, d, ok, cap);
  check(ok, "I2C burst read of the coordinate registers acknowledged");
  if (!ok) return;
  $display("[tb] COORD_ENABLE %08x, COORD_ADDR %08x, COORD_DATA %08x, COORD_STATUS %08x %s", d[0],
           d[1], d[2], d[3], when);
  check(d[0] == enable, $sformatf("COORD_ENABLE %08x %s, expected %08x", d[0], when, enable));
  check(d[1] == access_addr_value(), $sformatf(
        "COORD_ADDR %08x %s, expected %08x", d[1], when, access_addr_value()));
  if (written)
    check(d[2] == 32'(data), $sformatf("COORD_DATA %08x %s, expected %03x", d[2], when, data));
  check(d[3] == status, $sformatf("COORD_STATUS %08x %s, expected %08x", d[3], when, status));
  void'(sm_coord_check_regs(d[1], d[2]));
endtask

// the macro of a table, told apart by the code words of the entries written to it
task automatic access_find_macro(input int link, input int entries[$]);
  logic [63:0] image[];
  logic [AngleW-1:0] angle;
  bit known, same;
  int found;
  found = 0;
  foreach (sey_sram_model_pkg::paths[i]) begin
    if (sey_sram_model_pkg::words[i] != CoordMacroWords ||
        sey_sram_model_pkg::bits[i] != CoordMacroBits)
      continue;
    sey_sram_model_pkg::dump(i, image);
    same = 1'b1;
    foreach (entries[k]) begin
      coord_angle_at(link, entries[k], w_now, known, angle);
      same &= known && image[entries[k]][CoordMacroBits-1:0] == coord_code_word(angle);
    end
    if (!same) continue;
    coord_macro[link] = i;
    found++;
  end
  check(found == 1, $sformatf("table %0d found in %0d macros, expected one", link, found));
endtask

// every entry not yet written, loaded through the macro model in the first cycle of one crossing
task automatic access_fill(input int link, inout int unsigned rng);
  logic [63:0] image[];
  logic [AngleW-1:0] angle;
  logic [CoordMacroBits-1:0] wanted;
  bit known;
  int filled;
  longint w;
  sey_sram_model_pkg::dump(coord_macro[link], image);
  coord_first_cycle();
  w = w_now;
  filled = 0;
  for (int e = 0; e < CoordDepth; e++) begin
    coord_angle_at(link, e, w, known, angle);
    if (known) continue;
    angle  = coord_random_angle(rng);
    wanted = coord_code_word(angle);
    for (int b = 0; b < CoordMacroBits; b++)
    if (image[e][b] != wanted[b]) sey_sram_model_pkg::flip(coord_macro[link], e, b);
    #1;
    coord_history_push(link, e, w, angle);
    sm_coord_write(link, e, 32'(angle), w);
    filled++;
  end
  $display("[tb] table %0d: %0d entries filled through its macro model in crossing %0d", link,
           filled, w);
endtask

// every entry the testbench knows holds the clean code word of its angle
task automatic access_expect_tables(input int tables[$], input string when);
  logic [63:0] image[];
  logic [AngleW-1:0] angle;
  logic [CoordMacroBits-1:0] wanted;
  bit known;
  int compared, wrong;
  foreach (tables[j]) begin
    compared = 0;
    wrong = 0;
    sey_sram_model_pkg::dump(coord_macro[tables[j]], image);
    for (int e = 0; e < CoordDepth; e++) begin
      coord_angle_at(tables[j], e, w_now, known, angle);
      if (!known) continue;
      compared++;
      wanted = coord_code_word(angle);
      if (image[e][CoordMacroBits-1:0] == wanted) continue;
      wrong++;
      if (wrong <= 4)
        $display(
            "[tb] table %0d entry %0d holds %08x %s, expected %08x",
            tables[j],
            e,
            image[e][CoordMacroBits-1:0],
            when,
            wanted
        );
    end
    check(compared > 0 && wrong == 0, $sformatf(
          "table %0d %s: %0d of %0d entries differ from their code words",
          tables[j],
          when,
          wrong,
          compared
          ));
  end
endtask

// the writes of a carry run, then the same entries read back through auto-increment
task automatic access_carry_write(input int link, inout int unsigned rng);
  coord_set_addr(link, AccessRunFirst, 1'b1);
  for (int i = 0; i < AccessRunLength; i++) coord_write(coord_random_angle(rng));
  access_expect_addr(1'b1, $sformatf("after a write run from table %0d", link));
endtask

task automatic access_carry_read(input int link, input string when);
  coord_set_addr(link, AccessRunFirst, 1'b1);
  for (int i = 0; i < AccessRunLength; i++)
    access_data_read(access_angle(int'(coord_table), int'(coord_entry)), $sformatf(
                     "in a read run %s", when));
  access_expect_addr(1'b1, $sformatf("after a read run from table %0d %s", link, when));
endtask

// an entry that the pattern word reads in every row, rewritten in both phases
task automatic access_traffic(inout int unsigned rng, input bit avoid_entries[CoordDepth]);
  logic [31:0] word, slot, expect_slot, model_slot;
  bit shown;
  logic [AngleW-1:0] old_angle, new_angle;
  int unsigned known_bits;
  int entry;
  longint s;

  do entry = int'(xorshift(rng) % CoordDepth); while (avoid_entries[entry]);
  word = xorshift(rng);
  // valid with quality 15, which no link driver sends in quality mode 2
  word[27:23] = 5'b1_1111;
  word[22:16] = 7'(entry >> 1);
  word[14] = entry[0];
  wr(RegPatternAddr, 32'(AccessScrubTable << CoordAddrW));
  wr(RegPatternData, word);
  coord_pattern_words[AccessScrubTable].delete();
  coord_pattern_words[AccessScrubTable].push_back(word);
  coord_pattern_links = NumLinks'(1 << AccessScrubTable);
  wr(RegPatternEnable, 32'(1 << AccessScrubTable));
  wr(RegPatternControl, 32'h0000_0100);
  wr(RegCommand, 32'(1 << CmdBitPatternStart));
  access_watch_link = AccessScrubTable;
  wait_x(8);
  $display("[tb] table %0d entry %0d rewritten while playback reads it in every row",
           AccessScrubTable, entry);

  coord_set_addr(AccessScrubTable, entry, 1'b0);
  for (int i = 0; i < AccessTrafficWrites; i++) begin
    pattern_i2c_phase(i % 2);
    old_angle = access_angle(AccessScrubTable, entry);
    do new_angle = coord_random_angle(rng); while (new_angle == old_angle);
    coord_write(new_angle);
    s = u_i2c.write_sampled_w + 1;
    pattern_accepts_over(s - 1, s + 1);
    wait_x(AccessRowsAfter + 4);
    for (longint r = s - AccessRowsBefore; r <= s + AccessRowsAfter; r++) begin
      expect_slot = coord_converted(word, r < s ? old_angle : new_angle);
      model_slot = sm_coord_slot_stub(r, AccessScrubTable, word, known_bits);
      shown = access_slot.exists(r);
      slot = shown ? access_slot[r] : 32'h0;
      check(shown && slot == expect_slot, $sformatf(
            "row %0d of a write in crossing %0d: slot of link %0d %08x (shown %0d), expected %08x",
            r,
            s,
            AccessScrubTable,
            slot,
            shown,
            expect_slot
            ));
      check(((model_slot ^ expect_slot) & known_bits) == 0 && known_bits == '1, $sformatf(
            "row %0d: model slot %08x (known bits %08x), expected %08x",
            r,
            model_slot,
            known_bits,
            expect_slot
            ));
    end
  end

  wr(RegCommand, 32'(1 << CmdBitPatternStop));
  wait_x(8);
  wr(RegPatternEnable, 32'h0);
  wait_x(8);
  coord_pattern_links = '0;
  access_watch_link   = -1;
endtask

task automatic access_rx_reset();
  $display("[tb] rx reset of link %0d in crossing %0d", AccessRxLink, w_now);
  @(negedge rx_clk[AccessRxLink]);
  rx_rst_n[AccessRxLink] = 1'b0;
  sm_link_restart(AccessRxLink, $time + AccessRxResetCycles * CorePeriodPs);
  repeat (AccessRxResetCycles) @(negedge rx_clk[AccessRxLink]);
  rx_rst_n[AccessRxLink] = 1'b1;
endtask

task automatic access_core_reset();
  $display("[tb] core reset in crossing %0d", w_now);
  core_reset_assert();
  coord_enable_w.push_back(w_now);
  coord_enable_mask.push_back('0);
  repeat (AccessCoreResetCycles) @(negedge clk_core);
  core_reset_release();
  coord_table = '0;
  coord_entry = '0;
  coord_increment = 1'b0;
  coord_expect_corrected = 0;
  coord_expect_uncorrectable = 0;
  coord_expect_status = '0;
endtask

task automatic test_coord_access();
  int unsigned rng;
  int unsigned seed;
  int tables[$];
  bit upset_entries[CoordDepth];
  int entries[$];
  int single_entry, double_entry, double_second, double_other;
  int single_bit, data_bit, check_bit, check_second;
  logic [AngleW-1:0] angle, stored, stored_other, single_angle;
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  rng = seed * 32'h2F6B_4A1D + 32'h51C3_0E97;
  watchdog_limit = 2_000_000;
  quality_mode = 2;
  bring_up();
  coord_checking = 1'b1;
  access_expect_registers('0, '0, 1'b1, '0, "after the power-up");

  // carry runs from entry 255 into the next table and from table 15 into table 0
  access_carry_write(AccessCarryTable, rng);
  access_carry_write(AccessWrapTable, rng);
  access_carry_read(AccessCarryTable, "after the load");
  access_carry_read(AccessWrapTable, "after the load");

  // a write with bit 31 set reads the next entry into COORD_DATA
  coord_set_addr(AccessCarryTable, AccessRunFirst, 1'b1);
  coord_write(coord_random_angle(rng));
  access_expect_addr(1'b0, "after a write with bit 31 set");
  angle = access_angle(AccessCarryTable, CoordDepth - 1);
  access_data_read(angle, "after a write with bit 31 set");

  // with bit 31 clear the address holds over data reads and a write
  coord_set_addr(AccessCarryTable, CoordDepth - 1, 1'b0);
  angle = access_angle(AccessCarryTable, CoordDepth - 1);
  access_data_read(angle, "with the address held");
  access_data_read(angle, "read again with the address held");
  angle = coord_random_angle(rng);
  coord_write(angle);
  access_expect_written(angle, "after a write with the address held");

  tables  = '{AccessDoubleTable, AccessCarryTable, AccessScrubTable, AccessWrapTable};
  entries = '{AccessRunFirst, CoordDepth - 1};
  access_find_macro(AccessCarryTable, entries);
  access_find_macro(AccessWrapTable, entries);
  entries = '{0, 1};
  access_find_macro(AccessScrubTable, entries);
  access_find_macro(AccessDoubleTable, entries);
  foreach (tables[j]) if (coord_macro[tables[j]] < 0) return;
  access_fill(AccessScrubTable, rng);

  // upsets read back with every table disabled
  foreach (upset_entries[e]) upset_entries[e] = 1'b0;
  single_entry = 1;
  double_entry = 2 + int'(xorshift(rng) % (CoordDepth - 2));
  upset_entries[single_entry] = 1'b1;
  upset_entries[double_entry] = 1'b1;
  single_bit = int'(xorshift(rng) % CoordCodeW);
  data_bit = int'(xorshift(rng) % AngleW);
  check_bit = AngleW + int'(xorshift(rng) % CoordCheckW);
  check_second = AngleW +
      (check_bit - AngleW + 1 + int'(xorshift(rng) % (CoordCheckW - 1))) % CoordCheckW;
  coord_upset(AccessScrubTable, single_entry, single_bit, -1);
  angle  = access_angle(AccessScrubTable, double_entry);
  stored = angle ^ (AngleW'(1) << data_bit);
  coord_upset(AccessScrubTable, double_entry, data_bit, check_bit);
  angle = access_angle(AccessDoubleTable, 1);
  stored_other = angle ^ (AngleW'(1) << data_bit);
  coord_upset(AccessDoubleTable, 1, data_bit, check_second);

  single_angle = access_angle(AccessScrubTable, single_entry);
  coord_readback(AccessScrubTable, single_entry, single_angle, 1'b0, "with a single upset");
  coord_readback(AccessScrubTable, double_entry, stored, 1'b1, "with a double upset");
  coord_readback(AccessDoubleTable, 1, stored_other, 1'b1, "with a double upset");
  angle = coord_random_angle(rng);
  coord_write(angle);
  access_expect_written(angle, "after a write over a double upset");
  coord_expect_registers("after the read-backs", 1'b0);
  coord_expect_stored(AccessScrubTable, single_entry, single_angle, 1'b0, "after its read-back");
  coord_expect_stored(AccessScrubTable, double_entry, CoordReserved, 1'b0, "after its read-back");

  // the scrubber counts and latches once the table is enabled
  coord_set_enable(NumLinks'(1 << AccessScrubTable));
  coord_wait_scrub_pass(1);
  coord_expect_corrected = 1;
  coord_expect_uncorrectable = 1;
  coord_expect_status = CoordStatusLatched | 32'((AccessScrubTable << CoordAddrW) | double_entry);
  coord_expect_registers("after a scrub pass", 1'b0);
  coord_expect_stored(AccessScrubTable, single_entry, single_angle, 1'b1, "after a scrub pass");
  coord_expect_stored(AccessScrubTable, double_entry, CoordReserved, 1'b1, "after a scrub pass");
  coord_readback(AccessScrubTable, double_entry, CoordReserved, 1'b0, "after the scrubber");

  // status cleared, the entry loaded again, and a second uncorrectable entry latched
  wr(RegCoordStatus, CoordStatusLatched);
  coord_expect_status = '0;
  access_expect_registers(32'(1 << AccessScrubTable), '0, 1'b0, '0, "after the status clear");
  coord_write(coord_random_angle(rng));
  do double_second = int'(xorshift(rng) % CoordDepth); while (upset_entries[double_second]);
  upset_entries[double_second] = 1'b1;
  coord_upset(AccessScrubTable, double_second, check_bit, check_second);
  coord_wait_scrub_pass(1);
  coord_expect_uncorrectable = 2;
  coord_expect_status = CoordStatusLatched | 32'((AccessScrubTable << CoordAddrW) | double_second);
  coord_expect_registers("after a second double upset", 1'b0);

  // writes seen by the trigger path from the row of their crossing
  access_traffic(rng, upset_entries);

  // receive reset: registers and tables untouched
  access_rx_reset();
  angle = access_angle(int'(coord_table), int'(coord_entry));
  access_expect_registers(32'(1 << AccessScrubTable), coord_expect_status, 1'b1, angle,
                          "after an rx reset");
  access_expect_tables(tables, "after an rx reset");

  // core reset: registers cleared, tables kept
  access_core_reset();
  access_expect_registers('0, '0, 1'b1, '0, "after a core reset");
  align_and_handover(w_release);
  access_expect_tables(tables, "after a core reset");
  access_carry_read(AccessWrapTable, "after a core reset");
  do double_other = int'(xorshift(rng) % CoordDepth); while (upset_entries[double_other]);
  angle = access_angle(AccessScrubTable, double_other);
  coord_readback(AccessScrubTable, double_other, angle, 1'b0, "after a core reset");

  // a scrub pass over the kept table finds nothing
  coord_set_enable(NumLinks'(1 << AccessScrubTable));
  coord_wait_scrub_pass(1);
  coord_expect_registers("after a scrub pass following the core reset", 1'b0);
  coord_report();
endtask
