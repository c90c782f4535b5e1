module tb_coord_smoke;
  import sey_pkg::*;

  localparam int WatchdogCycles = 200000;
  localparam int LoadedTables = 4;
  localparam int StretchPercent = 5;
  localparam int ReadBackBound = 5;

  logic clk;
  logic rst_n;
  logic ecc_single;
  logic ecc_double;
  logic seu;

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_coord_if coord ();
  sey_coord_access_if access ();

  sey_coord_lut dut (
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int passed;
  int failed;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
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

  // what the tables hold, as written by this testbench
  logic [AngleW-1:0] angle_of[NumLinks][CoordDepth];
  bit known[NumLinks][CoordDepth];
  bit reserved[NumLinks][CoordDepth];
  int macro_id[NumLinks];
  int forced_position[NumLinks];

  // crossings: phase 0, an occasional middle cycle, then the last cycle
  logic [NumLinks-1:0] enable_at_load;
  logic [NumLinks-1:0][StubPositionW-1:0] position_at_load;
  bit strobe;
  bit stretch_next;
  int crossings;
  int path_checks;
  int path_mismatches;

  // The aligner loads its row in the cycle after phase 0, which is the middle cycle of a
  // stretched crossing. A quarter of the stretched crossings load in their last cycle instead, as
  // after a wrong phase, which leaves the middle edge free.
  bit middle_load;
  bit row_loaded;

  task automatic present_row();
    coord.load = 1'b1;
    for (int link = 0; link < NumLinks; link++) begin
      coord.position[link] = forced_position[link] >= 0 ? StubPositionW'(forced_position[link]) :
          StubPositionW'($urandom());
    end
    row_loaded = 1'b1;
    crossings++;
  endtask

  initial begin
    timing.phase = 1'b1;
    timing.xing = 1'b0;
    coord.load = 1'b0;
    coord.position = '0;
    strobe = 1'b0;
    row_loaded = 1'b0;
    crossings = 0;
    @(posedge rst_n);
    forever begin
      @(posedge clk);
      #1;
      strobe = row_loaded;
      row_loaded = 1'b0;
      timing.xing = 1'b1;
      timing.phase = 1'b0;
      coord.load = 1'b0;
      stretch_next = $urandom_range(99) < StretchPercent;
      middle_load = stretch_next && $urandom_range(3) != 0;
      if (stretch_next) begin
        @(posedge clk);
        #1;
        strobe = 1'b0;
        timing.xing = 1'b0;
        timing.phase = 1'b0;
        if (middle_load) present_row();
      end
      @(posedge clk);
      #1;
      strobe = 1'b0;
      timing.xing = 1'b0;
      timing.phase = 1'b1;
      coord.load = 1'b0;
      if (!middle_load) present_row();
    end
  end

  // path: every written entry leaves the tables corrected, or reserved after a double error
  always @(posedge clk) begin
    if (coord.load) begin
      enable_at_load   <= cfg.coord_enable;
      position_at_load <= coord.position;
    end
    if (strobe) begin
      for (int link = 0; link < NumLinks; link++) begin
        int entry;
        logic [AngleW-1:0] expected;
        entry = int'(position_at_load[link]);
        if (known[link][entry]) begin
          expected = reserved[link][entry] ? AngleReserved : angle_of[link][entry];
          path_checks++;
          if (coord.angle[link] !== expected) begin
            path_mismatches++;
            if (path_mismatches <= 5) begin
              $display("  path: link %0d entry %0d angle %h, expected %h", link, entry,
                       coord.angle[link], expected);
            end
          end
        end
      end
      if (coord.convert !== enable_at_load) begin
        path_mismatches++;
        $display("  path: convert %h, expected %h", coord.convert, enable_at_load);
      end
    end
  end

  // events
  int singles;
  int doubles;
  bit seu_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      singles += int'(ecc_single);
      doubles += int'(ecc_double);
      seu_seen |= seu;
    end
  end

  // indirect access, held final_crossing the acknowledge like the control port does
  int read_back_latest;

  task automatic access_op(input bit write, input int table_index, input int entry,
                           input logic [AngleW-1:0] value, output logic [AngleW-1:0] rdata,
                           output bit error);
    int waited;
    if (write) begin
      known[table_index][entry] = 0;
    end
    // raised in a phase-0 cycle, as a register write that takes effect in that crossing
    // a step behind the crossing generator, which changes its outputs one unit after the edge
    #1;
    while (!(timing.xing === 1'b1)) begin
      @(posedge clk);
      #2;
    end
    access.req = 1'b1;
    access.we = write;
    access.table_index = LinkIdxW'(table_index);
    access.entry = CoordAddrW'(entry);
    access.wdata = encode(value);
    // a write is acknowledged in the cycle of its free edge, so the acknowledge is sampled late
    waited = 1;
    forever begin
      @(negedge clk);
      if (access.ack) break;
      @(posedge clk);
      #2;
      waited++;
    end
    rdata = access.rdata;
    error = access.rdata_error;
    // the port takes the word at the end of the acknowledge cycle
    if (!write && waited + 1 > read_back_latest) begin
      read_back_latest = waited + 1;
    end
    @(posedge clk);
    #1;
    access.req = 1'b0;
    if (write) begin
      angle_of[table_index][entry] = value;
      reserved[table_index][entry] = 0;
      known[table_index][entry] = 1;
    end
  endtask

  task automatic write_entry(input int table_index, input int entry,
                             input logic [AngleW-1:0] value);
    logic [AngleW-1:0] unused_data;
    bit unused_error;
    access_op(1'b1, table_index, entry, value, unused_data, unused_error);
  endtask

  task automatic read_entry(input int table_index, input int entry, output logic [AngleW-1:0] value,
                            output bit error);
    access_op(1'b0, table_index, entry, '0, value, error);
  endtask

  task automatic wait_crossings(input int count);
    int final_crossing;
    final_crossing = crossings + count;
    while (crossings < final_crossing) begin
      @(posedge clk);
    end
  endtask

  // macro words straight from the model, to see the effect of a write-back
  task automatic stored_word(input int table_index, input int entry, output logic [63:0] word);
    logic [63:0] contents[];
    sey_sram_model_pkg::dump(macro_id[table_index], contents);
    word = contents[entry];
  endtask

  initial begin
    int errors;
    int upsets;
    int expected_singles;
    int expected_doubles;
    int table_index;
    int entry;
    int first_bit;
    int second_bit;
    logic [AngleW-1:0] value;
    logic [63:0] saved[NumLinks];
    logic [63:0] word;
    int checks_before;
    bit error;

    passed = 0;
    failed = 0;
    path_checks = 0;
    path_mismatches = 0;
    singles = 0;
    doubles = 0;
    seu_seen = 0;
    read_back_latest = 0;
    rst_n = 1'b0;
    cfg.coord_enable = '0;
    access.req = 1'b0;
    access.we = 1'b0;
    access.table_index = '0;
    access.entry = '0;
    access.wdata = '0;
    access.status_clear = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      for (int index = 0; index < CoordDepth; index++) begin
        known[link][index] = 0;
        reserved[link][index] = 0;
      end
      macro_id[link] = -1;
      forced_position[link] = -1;
    end
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // each table's macro model by its path
    foreach (sey_sram_model_pkg::paths[id]) begin
      for (int link = 0; link < NumLinks; link++) begin
        string key;
        string path;
        key  = $sformatf("gen_table[%0d]", link);
        path = sey_sram_model_pkg::paths[id];
        for (int at = 0; at + key.len() <= path.len(); at++) begin
          if (path.substr(at, at + key.len() - 1) == key) macro_id[link] = id;
        end
      end
    end
    errors = 0;
    for (int link = 0; link < NumLinks; link++) errors += int'(macro_id[link] < 0);
    check(errors == 0, "one macro model per table");

    // load the tables in use, and one entry of every other table
    for (int link = 0; link < LoadedTables; link++) begin
      for (int index = 0; index < CoordDepth; index++) begin
        write_entry(link, index, AngleW'($urandom()));
      end
    end
    for (int link = LoadedTables; link < NumLinks; link++) begin
      write_entry(link, link, AngleW'($urandom()));
    end

    errors = 0;
    for (int trial = 0; trial < 64; trial++) begin
      table_index = $urandom_range(LoadedTables - 1);
      entry = $urandom_range(CoordDepth - 1);
      read_entry(table_index, entry, value, error);
      if (value !== angle_of[table_index][entry] || error) errors++;
    end
    check(errors == 0, "read-back of written entries");
    check(read_back_latest <= ReadBackBound, $sformatf(
          "read-back ready by core cycle %0d of the access crossing", read_back_latest));
    check(singles == 0 && doubles == 0, "no table event while every table is off");

    // conversion on: the path sees every written entry
    cfg.coord_enable = NumLinks'((1 << LoadedTables) - 1);
    wait_crossings(2000);
    check(path_checks > 0 && path_mismatches == 0, $sformatf(
          "path angles, %0d checks, %0d mismatches", path_checks, path_mismatches));

    // single upsets in enabled tables, one per entry, all corrected and counted once
    expected_singles = singles;
    upsets = 0;
    for (int link = 0; link < LoadedTables; link++) begin
      for (int trial = 0; trial < 8; trial++) begin
        entry = trial * 31 + link;
        first_bit = $urandom_range(CoordWordW - 1);
        sey_sram_model_pkg::flip(macro_id[link], entry, first_bit);
        upsets++;
      end
    end
    expected_singles += upsets;
    wait_crossings(CoordDepth * LoadedTables + 64);
    check(singles == expected_singles, $sformatf(
          "single upsets counted once: %0d events, expected %0d", singles, expected_singles));
    check(doubles == 0, "no uncorrectable event from single upsets");
    errors = 0;
    for (int link = 0; link < LoadedTables; link++) begin
      for (int trial = 0; trial < 8; trial++) begin
        entry = trial * 31 + link;
        read_entry(link, entry, value, error);
        if (value !== angle_of[link][entry] || error) errors++;
      end
    end
    check(errors == 0, "upset entries read back clean");
    check(singles == expected_singles, "a read-back is never counted");

    // a single upset in a check bit is written back as the word was stored
    stored_word(1, 77, saved[1]);
    sey_sram_model_pkg::flip(macro_id[1], 77, AngleW + 2);
    wait_crossings(CoordDepth * LoadedTables + 64);
    stored_word(1, 77, word);
    check(word == saved[1], "check-bit upset written back to the stored word");
    check(singles == expected_singles + 1, "check-bit upset counted once");
    expected_singles++;

    // a slow-control write at the first free edge after the check cancels the write-back
    sey_sram_model_pkg::flip(macro_id[3], 150, 4);
    expected_singles++;
    while (!ecc_single) begin
      @(posedge clk);
      #1;
    end
    write_entry(3, 150, 12'h5a5);
    wait_crossings(CoordDepth * LoadedTables + 64);
    read_entry(3, 150, value, error);
    check(value == 12'h5a5 && !error, $sformatf(
          "write over a pending write-back kept, read %h", value));
    check(singles == expected_singles, "the overwritten entry is clean");

    // upsets in a table that is off are neither counted nor repaired
    stored_word(LoadedTables + 1, 5, saved[2]);
    sey_sram_model_pkg::flip(macro_id[LoadedTables+1], 5, 3);
    wait_crossings(CoordDepth * LoadedTables + 64);
    check(singles == expected_singles, "no event from a table that is off");
    stored_word(LoadedTables + 1, 5, word);
    check(word != saved[2], "a table that is off is not scrubbed");

    // double upset: reserved angle on the path, counted once, latched, and rewritten as reserved
    expected_doubles = doubles;
    table_index = 2;
    entry = 200;
    first_bit = 1;
    second_bit = 9;
    // the table is off while the path reads the upset entry, so the scrubber cannot rewrite it first
    cfg.coord_enable[table_index] = 1'b0;
    sey_sram_model_pkg::flip(macro_id[table_index], entry, first_bit);
    sey_sram_model_pkg::flip(macro_id[table_index], entry, second_bit);
    reserved[table_index][entry] = 1;
    forced_position[table_index] = entry;
    checks_before = path_checks;
    wait_crossings(4);
    forced_position[table_index] = -1;
    check(path_checks >= checks_before + 3 && path_mismatches == 0,
          "reserved angle on the path for an uncorrectable entry");
    cfg.coord_enable[table_index] = 1'b1;
    wait_crossings(CoordDepth * LoadedTables + 64);
    check(doubles == expected_doubles + 1, $sformatf(
          "double upset counted once: %0d events, expected %0d", doubles, expected_doubles + 1));
    check(singles == expected_singles, "no correctable event from a double upset");
    check(
        access.status_latched && access.status_table == LinkIdxW'(table_index) &&
              access.status_entry == CoordAddrW'(entry),
        $sformatf(
        "status latched %0d, table %0d entry %0d",
        access.status_latched,
        access.status_table,
        access.status_entry
        ));
    read_entry(table_index, entry, value, error);
    check(value == AngleReserved && !error,
          "uncorrectable entry rewritten with the reserved angle");

    // a second double error keeps the first in the status, and a clear frees it
    sey_sram_model_pkg::flip(macro_id[0], 3, 0);
    sey_sram_model_pkg::flip(macro_id[0], 3, 17);
    reserved[0][3] = 1;
    wait_crossings(CoordDepth * LoadedTables + 64);
    check(doubles == expected_doubles + 2, "second double upset counted");
    check(
        access.status_table == LinkIdxW'(table_index) && access.status_entry == CoordAddrW'(entry),
        "first uncorrectable entry stays latched");
    @(posedge clk);
    #1;
    access.status_clear = 1'b1;
    @(posedge clk);
    #1;
    access.status_clear = 1'b0;
    check(!access.status_latched, "status cleared");

    // software rewrites the entry
    write_entry(table_index, entry, 12'h123);
    write_entry(0, 3, 12'h456);
    wait_crossings(64);
    check(path_mismatches == 0, $sformatf(
          "path angles through the upsets, %0d checks, %0d mismatches", path_checks, path_mismatches
          ));
    check(!seu_seen, "no voter mismatch");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL watchdog after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
