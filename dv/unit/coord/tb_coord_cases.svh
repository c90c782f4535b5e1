  // random slow-control traffic and accesses placed against the row of their crossing
  task automatic run_mixed(int count, int stretch_one_in = 30);
    for (int index = 0; index < count; index++) begin
      int pick;
      int cycles;
      pick = $urandom_range(99);
      cycles = ($urandom_range(stretch_one_in - 1) == 0) ? 3 : 2;
      if (pick < 6) begin
        run_crossing(cycles, race_e'(1 + $urandom_range(3)));
      end else begin
        if (pick < 14 && requests.size() < 2) begin
          if ($urandom_range(1)) begin
            write_entry($urandom_range(NumLinks - 1), $urandom_range(CoordDepth - 1),
                        AngleW'($urandom()));
          end else begin
            read_entry($urandom_range(NumLinks - 1), $urandom_range(CoordDepth - 1));
          end
        end
        run_crossing(cycles);
      end
    end
  endtask

  function automatic void make_hot_list(int count);
    hot_list.delete();
    repeat (count) hot_list.push_back($urandom_range(Entries - 1));
  endfunction

  // an entry of one of the given tables that is clean and waits for no write-back
  function automatic int pick_clean(logic [NumLinks-1:0] tables);
    int link;
    int entry;
    if (tables == '0) return None;
    for (int attempt = 0; attempt < 1000; attempt++) begin
      link  = $urandom_range(NumLinks - 1);
      entry = $urandom_range(CoordDepth - 1);
      if (tables[link] && clean_entry(link, entry)) return link * CoordDepth + entry;
    end
    return None;
  endfunction

  // upsets planted at random in enabled and disabled tables, with their expected events
  int planted_enabled_singles;
  int planted_enabled_doubles;
  int planted_disabled_singles;
  int planted_disabled_doubles;
  int planted[$];

  task automatic plant_set(logic [NumLinks-1:0] tables, int count);
    planted_enabled_singles = 0;
    planted_enabled_doubles = 0;
    planted_disabled_singles = 0;
    planted_disabled_doubles = 0;
    planted.delete();
    for (int index = 0; index < count; index++) begin
      int where;
      int flips;
      do where = pick_clean(tables); while (where inside {planted});
      flips = 1 + index % 2;
      plant(where / CoordDepth, where % CoordDepth, flips);
      planted.push_back(where);
      hot_list.push_back(where);
      if (cfg.coord_enable[where/CoordDepth]) begin
        if (flips == 1) planted_enabled_singles++;
        else planted_enabled_doubles++;
      end else begin
        if (flips == 1) planted_disabled_singles++;
        else planted_disabled_doubles++;
      end
      run_crossing();
    end
  endtask

  task automatic read_planted();
    foreach (planted[index]) read_entry(planted[index] / CoordDepth, planted[index] % CoordDepth);
    drain();
  endtask

  int singles_base;
  int doubles_base;

  task automatic mark_counts();
    singles_base = singles_seen;
    doubles_base = doubles_seen;
  endtask

  task automatic expect_new(string when, int singles, int doubles);
    expect_counts(when, -1, -1);
    check(singles_seen - singles_base == singles && doubles_seen - doubles_base == doubles,
          $sformatf("%s: %0d/%0d new events, %0d/%0d planted", when, singles_seen - singles_base,
                    doubles_seen - doubles_base, singles, doubles));
  endtask

  int race_singles;
  int race_doubles;

  // The scrubber finds an upset just ahead of it, and a write is placed at its write-back edge.
  // With a late row the write is made at the free edge that ends the check cycle, and the
  // write-back of another entry waits for the next crossing.
  task automatic scrub_race(int mode, int flips, bit late_row = 1'b0);
    int link;
    int entry;
    int enabled;
    int wait_crossings;
    enabled = $countones(cfg.coord_enable);
    link = lowest_enabled(cfg.coord_enable, scrub_table);
    entry = (scrub_entry + 1) % CoordDepth;
    if (link == None) link = lowest_enabled(cfg.coord_enable, 0);
    if (!clean_entry(link, entry)) begin
      run(2);
      return;
    end
    plant(link, entry, flips);
    if (flips == 1) race_singles++;
    else race_doubles++;
    race_table = link;
    race_entry = entry;
    race_other_entry = (entry + 1 + $urandom_range(CoordDepth - 2)) % CoordDepth;
    race_on_find = mode;
    wait_crossings = 0;
    while (race_on_find != RaceOff && wait_crossings < 2 * enabled + 4) begin
      run_crossing(late_row ? 3 : 2, RaceNone, late_row);
      wait_crossings++;
    end
    check(race_on_find == RaceOff, $sformatf(
          "upset of table %0d entry %0d just ahead of the scrubber not found in %0d crossings",
          link, entry, wait_crossings));
    race_on_find = RaceOff;
    run(3);
  endtask

  // a double error read at the first edge of the crossing before the clear stays cleared, and one
  // read at the first edge of the clear's own crossing latches
  task automatic status_clear_race(bit same_crossing);
    int link;
    int entry;
    drain();
    if (access.status_latched) clear_status();
    run(2);
    link  = lowest_enabled(cfg.coord_enable, scrub_table);
    entry = scrub_entry;
    if (link == None) begin
      link  = lowest_enabled(cfg.coord_enable, 0);
      entry = (scrub_entry + 1) % CoordDepth;
    end
    if (writeback_valid || !clean_entry(link, entry)) begin
      run(2);
      return;
    end
    plant(link, entry, 2);
    if (!same_crossing) run_crossing();
    clear_status();
    run(4);
    check(access.status_latched == same_crossing, $sformatf(
          "status %0b after a clear in the crossing %s the read of table %0d entry %0d",
          access.status_latched, same_crossing ? "of" : "after", link, entry));
    clear_races++;
  endtask

  int clear_races;

  // one copy of one bit of a voted register of the table unit, for one cycle
  int voted[$];

  task automatic upset_voted(int count);
    voted.delete();
    for (int id = 0; id < tb_seu_pkg::paths.size(); id++) begin
      string path;
      path = tb_seu_pkg::paths[id];
      for (int at = 0; at + 5 <= path.len(); at++) begin
        if (path.substr(at, at + 4) == ".dut.") begin
          voted.push_back(id);
          break;
        end
      end
    end
    check(voted.size() > 0, "no voted register found in the table unit");
    if (voted.size() == 0) return;
    for (int index = 0; index < count; index++) begin
      int id;
      int seen_before;
      longint at_ps;
      id = voted[$urandom_range(voted.size() - 1)];
      seen_before = seu_seen;
      seu_allowed_until = cycle + 1000;
      fork
        tb_seu_pkg::upset(id, 1 << $urandom_range(2), $urandom_range(tb_seu_pkg::widths[id] - 1),
                          at_ps);
      join_none
      run_mixed(3);
      seu_allowed_until = cycle + 2;
      run_mixed(1);
      check(seu_seen > seen_before, $sformatf("upset of one copy of %s not reported",
                                              tb_seu_pkg::paths[id]));
      run_mixed($urandom_range(1, 20));
    end
  endtask

  int held_word_trials;

  // upset of the code word held between the scrubber's read and its write-back
  task automatic upset_held_word(int trials);
`ifdef COORD_HELD_WORD
    for (int trial = 0; trial < trials; trial++) begin
      int link;
      int entry;
      int flip_at;
      logic [MacroW-1:0] original;
      logic [63:0] contents[];
      decoded_t decoded;
      link  = lowest_enabled(cfg.coord_enable, scrub_table);
      entry = (scrub_entry + 1) % CoordDepth;
      if (link == None) link = lowest_enabled(cfg.coord_enable, 0);
      if (!clean_entry(link, entry)) begin
        run(2);
        continue;
      end
      original = image[link][entry];
      plant(link, entry, 1);
      for (int wait_crossings = 0; wait_crossings < 40; wait_crossings++) begin
        if (writeback_valid && writeback_table == link && writeback_entry == entry) break;
        run_crossing();
      end
      check(writeback_valid && writeback_table == link && writeback_entry == entry, $sformatf(
            "no write-back of table %0d entry %0d to upset", link, entry));
      // the read was at the last crossing's first edge, and the write-back is due at the end of
      // the coming first cycle
      flip_at = $urandom_range(CoordWordW - 1);
      #1;
      `COORD_HELD_WORD[flip_at] = ~`COORD_HELD_WORD[flip_at];
      writeback_word[flip_at] = ~writeback_word[flip_at];
      drive_cycle(KindXing);
      drive_cycle(KindLast);
      run(2);
      sey_sram_model_pkg::dump(sram_of_table[link], contents);
      decoded = decode(contents[entry][MacroW-1:0]);
      check(decoded.errors == 2 || decoded.angle == original[AngleW-1:0],
            $sformatf("held word upset at bit %0d: table %0d entry %0d decodes as %0d errors, %h, written %h",
                      flip_at, link, entry, decoded.errors, decoded.angle, original[AngleW-1:0]));
      image[link][entry] = contents[entry][MacroW-1:0];
      held_word_trials++;
    end
`else
    check(trials == 0, "held word upset not run: no hierarchical name for the held code word");
`endif
  endtask

  int held_write_trials;

  // Writes whose code word is upset in the access port before its free edge. The entry must
  // decode as the written angle with a single error, or with a double error, and the scrubber
  // then repairs it or replaces it with the reserved angle.
  task automatic upset_held_write(int trials);
    int where[$];
    logic [AngleW-1:0] angle[$];
    int flipped[$];
    int singles;
    int doubles;
    logic [NumLinks-1:0] tables;
    tables = cfg.coord_enable;
    singles = 0;
    doubles = 0;
    mark_counts();
    for (int trial = 0; trial < trials; trial++) begin
      int chosen;
      int first;
      int second;
      logic [CoordWordW-1:0] flips;
      do chosen = pick_clean(tables); while (chosen inside {where});
      first = $urandom_range(CoordWordW - 1);
      do second = $urandom_range(CoordWordW - 1); while (second == first);
      flips = CoordWordW'(1) << first;
      if (trial % 2 == 1) flips |= CoordWordW'(1) << second;
      where.push_back(chosen);
      angle.push_back(AngleW'($urandom()));
      flipped.push_back($countones(flips));
      write_entry(chosen / CoordDepth, chosen % CoordDepth, angle[trial], flips);
      if (trial % 2 == 1) doubles++;
      else singles++;
      drain();
    end

    // as stored, before the scrubber has visited every entry
    foreach (where[index]) begin
      logic [63:0] contents[];
      decoded_t decoded;
      int link;
      int entry;
      link  = where[index] / CoordDepth;
      entry = where[index] % CoordDepth;
      sey_sram_model_pkg::dump(sram_of_table[link], contents);
      decoded = decode(contents[entry][MacroW-1:0]);
      check(decoded.errors == 2 ? flipped[index] == 2 :
            decoded.angle == (flipped[index] == 2 ? AngleReserved : angle[index]), $sformatf(
            "write of %h to table %0d entry %0d with %0d held bits upset decodes as %h, %0d errors",
            angle[index], link, entry, flipped[index], decoded.angle, decoded.errors));
      read_entry(link, entry);
    end
    drain();

    settle();
    expect_new("held write upsets", singles, doubles);
    foreach (where[index]) begin
      logic [63:0] contents[];
      int link;
      int entry;
      link  = where[index] / CoordDepth;
      entry = where[index] % CoordDepth;
      sey_sram_model_pkg::dump(sram_of_table[link], contents);
      check(contents[entry][MacroW-1:0] ==
            encode(flipped[index] == 2 ? AngleReserved : angle[index]), $sformatf(
            "table %0d entry %0d after the scrubber holds %h, written %h with %0d bits upset",
            link, entry, contents[entry][MacroW-1:0], angle[index], flipped[index]));
      held_write_trials++;
    end
  endtask

  initial begin
    trace = $test$plusargs("trace");
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    crossing = 0;
    reset_q = 1'b1;
    held_word_trials = 0;
    held_write_trials = 0;
    idle_edges = 0;
    row_kind = KindLast;
    middle_loads = 0;
    late_rows = 0;
    check_free_edges = 0;
    check_free_accesses = 0;
    check_free_pending = 0;
    deferred_writebacks = 0;
    wrong_phases = 0;
    wrong_phase_ops = 0;
    displaced_angles = 0;
    scrub_read_cycle = None;
    clear_races = 0;
    path_singles = 0;
    path_doubles = 0;
    build_columns();
    rst_n = 1'b0;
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
    cfg.coord_enable = '0;
    coord.load = 1'b0;
    coord.position = '0;
    aligned.row = '0;
    aligned.strobe = 1'b0;
    aligned.bx = '0;
    aligned.discontinuity = 1'b0;
    aligned.out_of_sync = '0;
    access.req = 1'b0;
    access.we = 1'b0;
    access.table_index = '0;
    access.entry = '0;
    access.wdata = '0;
    access.status_clear = 1'b0;
    mapped = 1'b0;
    worst_margin = 1 << 30;
    seu_allowed_until = 0;
    race_on_find = RaceOff;
    interval_mask = '0;
    for (int link = 0; link < NumLinks; link++) begin
      for (int entry = 0; entry < CoordDepth; entry++) last_visit[link][entry] = None;
    end
    repeat (4) drive_cycle(KindIdle);
    rst_n <= 1'b1;
    repeat (3) drive_cycle(KindIdle);

    // load every table with conversion off, then find each table's macro and read back
    for (int entry = 0; entry < CoordDepth; entry++) begin
      for (int link = 0; link < NumLinks; link++) write_entry(link, entry, AngleW'($urandom()));
    end
    while (requests.size() > 0 || active_valid) run_crossing(($urandom_range(7) == 0) ? 3 : 2);
    run(3);
    map_macros();
    compare_tables("load");
    repeat (200) read_entry($urandom_range(NumLinks - 1), $urandom_range(CoordDepth - 1));
    drain();

    // enable patterns over random rows: none, all, walking one, walking zero, random
    make_hot_list(24);
    set_enable('0);
    run_mixed(300);
    set_enable('1);
    run_mixed(800);
    for (int link = 0; link < NumLinks; link++) begin
      set_enable(NumLinks'(1) << link);
      run_mixed(60);
    end
    for (int link = 0; link < NumLinks; link++) begin
      set_enable(~(NumLinks'(1) << link));
      run_mixed(30);
    end
    for (int trial = 0; trial < 40; trial++) begin
      set_enable(NumLinks'($urandom()));
      run_mixed(50);
    end
    expect_counts("enable patterns", 0, 0);

    // writes and reads in the crossing of the row that uses the entry
    set_enable('1);
    for (int trial = 0; trial < 400; trial++) begin
      run_crossing(2, race_e'(1 + trial % 4));
      if (trial % 3 == 0) run_crossing();
    end
    drain();
    check(path_meetings > 300, $sformatf("only %0d accesses met the row of their crossing",
                                         path_meetings));

    // a whole pass over one table and over every table, with the visit bound checked
    set_enable(16'h0100);
    run_mixed(2 * CoordDepth + 10);
    set_enable(16'h8421);
    run_mixed(2 * 4 * CoordDepth + 10);
    set_enable('1);
    run_mixed(NumLinks * CoordDepth + 50, 12);

    // single and double upsets in enabled and disabled tables
    set_enable(16'h0F0F);
    run(4);
    mark_counts();
    plant_set('1, 24);
    settle();
    expect_new("upsets, half the tables enabled", planted_enabled_singles, planted_enabled_doubles);
    check(status_latched == (planted_enabled_doubles > 0), "status after the first upsets");
    read_planted();
    foreach (planted[index]) begin
      int link;
      link = planted[index] / CoordDepth;
      if (!cfg.coord_enable[link]) begin
        check(errors_of(link, planted[index] % CoordDepth) != 0,
              "upset in a disabled table was corrected");
      end
    end
    mark_counts();
    set_enable('1);
    run(4);
    settle();
    expect_new("upsets, every table enabled", planted_disabled_singles, planted_disabled_doubles);
    clear_status();
    run(3);
    check(!access.status_latched, "status still latched after its clear");
    mark_counts();
    plant_set('1, 2);
    settle();
    expect_new("one more upset pair", 1, 1);
    clear_status();
    run(3);

    // upsets of the upper bits, which are neither used nor checked
    mark_counts();
    for (int trial = 0; trial < 16; trial++) begin
      int where;
      where = pick_clean('1);
      upset(where / CoordDepth, where % CoordDepth, $urandom_range(CoordWordW, MacroW - 1));
      hot_list.push_back(where);
      run_crossing();
    end
    settle();
    expect_new("upper bits", 0, 0);

    // a slow-control write meets the scrubber's write-back of the same entry, and of another
    set_enable(16'h0180);
    run(4);
    mark_counts();
    begin
      int cancelled;
      int placed;
      int deferred;
      cancelled = writebacks_cancelled;
      placed = races_placed;
      deferred = deferred_writebacks;
      for (int trial = 0; trial < 40; trial++) begin
        scrub_race(trial % 2 == 0 ? RaceSameEntry : RaceOtherEntry, trial % 4 < 2 ? 1 : 2,
                   trial >= 24);
      end
      check(races_placed - placed == 40, $sformatf("%0d of 40 races placed", races_placed - placed));
      check(writebacks_cancelled - cancelled >= 18, $sformatf(
            "only %0d write-backs cancelled by a write of the same entry",
            writebacks_cancelled - cancelled));
      check(deferred_writebacks - deferred >= 8, $sformatf(
            "only %0d write-backs made after a write at the end of their check cycle",
            deferred_writebacks - deferred));
    end
    expect_new("write-back races", race_singles, race_doubles);
    clear_status();

    // a status clear against the uncorrectable entry found just before it, and at its own edge
    for (int trial = 0; trial < 8; trial++) status_clear_race(trial % 2 == 1);
    check(clear_races >= 6, $sformatf("only %0d status clear races placed", clear_races));
    clear_status();

    // Stretched crossings, with the row loaded in the middle cycle, or in the last one so that
    // the check cycle of a first-edge read ends free. Some see a wrong phase in the third cycle.
    set_enable(16'h3003);
    for (int trial = 0; trial < 300; trial++) begin
      run_crossing(3, trial % 5 == 0 ? RaceWriteInMiddle : RaceNone, trial % 7 == 3,
                   trial % 7 == 5);
      run_mixed(1, 3);
    end
    drain();

    // upset of the held code word between the read and the write-back
    set_enable(16'h0010);
    run(4);
    upset_held_word(12);
    settle();
    clear_status();

    // upset of the code word of a slow-control write, held until its free edge
    set_enable(16'h0420);
    run(4);
    upset_held_write(16);
    clear_status();

    // upsets of one copy of the voted registers
    set_enable(16'hFFFF);
    upset_voted(60);
    run(4);

    // core reset in mid-traffic, with an access in the first cycle after it
    for (int trial = 0; trial < 8; trial++) begin
      int where;
      set_enable(NumLinks'($urandom()) | 16'h0001);
      run_mixed($urandom_range(10, 300));
      where = pick_clean(cfg.coord_enable);
      plant(where / CoordDepth, where % CoordDepth, 2);
      run_mixed($urandom_range(0, 40));
      if (trial % 2 == 0) drive_cycle(KindXing);
      rst_n <= 1'b0;
      active_valid = 1'b0;
      requests.delete();
      cfg.coord_enable <= '0;
      enable_pending = 1'b0;
      // a request held through the reset is neither acknowledged nor made until the reset ends
      if (trial % 4 == 1) write_entry($urandom_range(NumLinks - 1), $urandom_range(CoordDepth - 1),
                                      AngleW'($urandom()));
      // the reset synchronizer holds a core reset for two cycles at least
      repeat ($urandom_range(2, 4)) drive_cycle(KindIdle);
      if (trial % 3 == 0) write_entry($urandom_range(NumLinks - 1), $urandom_range(CoordDepth - 1),
                                      AngleW'($urandom()));
      else read_entry($urandom_range(NumLinks - 1), $urandom_range(CoordDepth - 1));
      rst_n <= 1'b1;
      repeat (trial % 4) drive_cycle(KindIdle);
      run_mixed(3);
      check(!access.status_latched, "status latched after a core reset");
      compare_tables("core reset");
      run_mixed(20);
    end
    drain();

    // random traffic with upsets, enable changes, stretched crossings and status clears
    for (int trial = 0; trial < 200; trial++) begin
      int where;
      set_enable(trial % 10 == 0 ? '1 : NumLinks'($urandom()));
      for (int step = 0; step < 4; step++) begin
        where = pick_clean('1);
        if (where != None) plant(where / CoordDepth, where % CoordDepth, 1 + $urandom_range(1));
        if ($urandom_range(3) == 0 && where != None) begin
          hot_list[$urandom_range(hot_list.size() - 1)] = where;
        end
        run_mixed($urandom_range(5, 40), 15);
      end
      if (access.status_latched && $urandom_range(1)) clear_status();
      if ($urandom_range(49) == 0) begin
        rst_n <= 1'b0;
        active_valid = 1'b0;
        requests.delete();
        cfg.coord_enable <= '0;
        enable_pending = 1'b0;
        repeat (2) drive_cycle(KindIdle);
        rst_n <= 1'b1;
        drive_cycle(KindIdle);
      end
    end
    set_enable('1);
    drain();
    settle();
    set_enable('0);
    run(4);
    compare_tables("end");
    expect_counts("end", -1, -1);

    check(idle_edges == 0, $sformatf("%0d free edges left idle against the reference", idle_edges));
    check(rows_checked > 30000 && converted_slots > 20000 && reserved_slots > 20,
          "too few rows, converted slots or reserved angles");
    check(path_singles > 0 && path_doubles > 0, $sformatf(
          "converted row reads of entries with a single and a double error: %0d and %0d",
          path_singles, path_doubles));
    check(writebacks > 50 && writebacks_cancelled > 10 && reads_checked > 500,
          "too few write-backs, cancelled write-backs or read-backs");
    check(middle_loads > 1000 && late_rows > 100, $sformatf(
          "stretched crossings with the row loaded in the middle cycle %0d, in the last %0d",
          middle_loads, late_rows));
    check(check_free_edges > 100 && check_free_accesses > 20 && check_free_pending > 10 &&
          deferred_writebacks > 5, $sformatf(
          "check cycles ending free %0d, with an access %0d, with an error %0d, written back %0d",
          check_free_edges, check_free_accesses, check_free_pending, deferred_writebacks));
    check(wrong_phases > 200 && wrong_phase_ops > 100 && displaced_angles > 50, $sformatf(
          "wrong phases in a third cycle %0d, accesses at their edge %0d, path angles replaced %0d",
          wrong_phases, wrong_phase_ops, displaced_angles));
    $display("rows %0d, converted slots %0d, reserved angles %0d, reads %0d, writes %0d",
             rows_checked, converted_slots, reserved_slots, reads_checked, writes_served);
    $display("scrubber reads %0d, write-backs %0d, cancelled %0d, events %0d/%0d",
             scrub_reads, writebacks, writebacks_cancelled, singles_seen, doubles_seen);
    $display("accesses meeting their row %0d, races placed %0d, held word upsets %0d", path_meetings,
             races_placed, held_word_trials);
    $display("held write upsets %0d", held_write_trials);
    check(held_write_trials == 16, $sformatf("%0d of 16 held write upsets", held_write_trials));
    $display("smallest visit margin %0d crossings, voter reports %0d cycles", worst_margin,
             seu_seen);
    $display("converted row reads of entries with a single error %0d, a double error %0d",
             path_singles, path_doubles);
    $display("free edges left idle against the reference %0d", idle_edges);
    $display("stretched crossings with the row loaded in the middle cycle %0d, in the last %0d",
             middle_loads, late_rows);
    $display("check cycles ending free %0d, with an access %0d, with an error %0d, written back %0d",
             check_free_edges, check_free_accesses, check_free_pending, deferred_writebacks);
    $display("wrong phases in a third cycle %0d, accesses at their edge %0d, path angles replaced %0d",
             wrong_phases, wrong_phase_ops, displaced_angles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_coord failed");
    $finish;
  end
