module tb_coord;
  import sey_pkg::*;

  localparam int WatchdogCycles = 3_000_000;
  localparam int MacroW = 32;
  localparam int EventLatency = 3;
  localparam int AckLatency = 3;
  localparam int None = -1;
  localparam int Entries = NumLinks * CoordDepth;
  localparam int RaceOff = 0;
  localparam int RaceSameEntry = 1;
  localparam int RaceOtherEntry = 2;
  localparam int LateRowOneIn = 6;
  localparam int WrongPhaseOneIn = 8;

  typedef enum int {
    KindXing,
    KindMiddle,
    KindLast,
    KindWrongLast,
    KindIdle
  } kind_e;

  typedef enum int {
    RaiseAny,
    RaiseXing,
    RaiseMiddle,
    RaiseLast
  } raise_e;

  typedef enum int {
    OpNone,
    OpRead,
    OpWrite,
    OpWriteBack,
    OpScrub
  } op_e;

  typedef enum int {
    RaceNone,
    RaceWriteInXing,
    RaceReadInXing,
    RaceWriteInMiddle,
    RaceWriteInLast
  } race_e;

  typedef struct {
    bit                    we;
    int                    table_index;
    int                    entry;
    logic [AngleW-1:0]     wdata;
    logic [CoordWordW-1:0] flips;
    raise_e                raise;
  } request_t;

  typedef struct {
    op_e               op;
    int                table_index;
    int                entry;
    logic [MacroW-1:0] word;
  } edge_op_t;

  // scrubber state before a read, restored when the design made no read at that edge
  typedef struct {
    int                scrub_table;
    int                scrub_entry;
    bit                writeback_valid;
    int                writeback_table;
    int                writeback_entry;
    bit                writeback_deferred;
    logic [MacroW-1:0] writeback_word;
    int                scrub_read_cycle;
    bit                status_latched;
    int                status_table;
    int                status_entry;
    int                status_settle;
    int                last_visit;
    int                extra_at_visit;
    int                singles;
    int                doubles;
  } scrub_state_t;

  typedef struct {
    int                errors;
    logic [AngleW-1:0] angle;
    int                located;
  } decoded_t;

  typedef struct {
    logic [NumLinks-1:0][AngleW-1:0] angle;
    logic [NumLinks-1:0]             convert;
  } path_t;

  typedef struct {
    slot_t [NumSlots-1:0] frame;
    int                   due;
  } frame_t;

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

  bit trace;
  int trace_from;
  int passed;
  int failed;
  int cycle;
  int crossing;

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 60) $display("FAIL cycle %0d crossing %0d: %s", cycle, crossing, message);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
  end

  // reference code: Hsiao columns of weight 3, then 5, in ascending order
  logic [CoordCheckW-1:0] columns[AngleW];

  function automatic void build_columns();
    int found;
    found = 0;
    for (int weight = 3; weight <= CoordCheckW; weight += 2) begin
      for (int value = 0; value < (1 << CoordCheckW); value++) begin
        if ($countones(value) == weight && found < AngleW) begin
          columns[found] = CoordCheckW'(value);
          found++;
        end
      end
    end
  endfunction

  function automatic logic [MacroW-1:0] encode(logic [AngleW-1:0] angle);
    logic [CoordCheckW-1:0] check_bits;
    check_bits = '0;
    for (int index = 0; index < AngleW; index++) begin
      if (angle[index]) check_bits ^= columns[index];
    end
    return MacroW'({check_bits, angle});
  endfunction

  // errors 0 clean, 1 corrected (located is the code bit), 2 uncorrectable with the angle as stored
  function automatic decoded_t decode(logic [MacroW-1:0] word);
    decoded_t result;
    logic [CoordCheckW-1:0] syndrome;
    syndrome = word[CoordWordW-1:AngleW];
    for (int index = 0; index < AngleW; index++) begin
      if (word[index]) syndrome ^= columns[index];
    end
    result.angle   = word[AngleW-1:0];
    result.located = None;
    result.errors  = 0;
    if (syndrome != 0) begin
      result.errors = 2;
      for (int index = 0; index < AngleW; index++) begin
        if (syndrome == columns[index]) begin
          result.errors = 1;
          result.located = index;
          result.angle[index] = ~result.angle[index];
        end
      end
      if ($countones(syndrome) == 1) begin
        result.errors = 1;
        for (int index = 0; index < CoordCheckW; index++) begin
          if (syndrome[index]) result.located = AngleW + index;
        end
      end
    end
    return result;
  endfunction

  function automatic logic [AngleW-1:0] path_angle(logic [MacroW-1:0] word);
    decoded_t decoded;
    decoded = decode(word);
    return decoded.errors == 2 ? AngleReserved : decoded.angle;
  endfunction

  // reference selector: best remaining valid word, ties to the lower link, then the slot format
  function automatic slot_t [NumSlots-1:0] reference_frame(aligned_row_t row, path_t path);
    slot_t [NumSlots-1:0] result;
    logic  [NumLinks-1:0] taken;
    result = '0;
    taken  = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      int best;
      best = None;
      for (int link = 0; link < NumLinks; link++) begin
        if (row[link].status == StatusValid && !taken[link]) begin
          if (best == None || row[link].stub[26:23] > row[best].stub[26:23]) best = link;
        end
      end
      if (best != None) begin
        stub_t stub;
        stub = row[best].stub;
        taken[best] = 1'b1;
        result[slot].valid = 1'b1;
        result[slot].link = LinkIdxW'(best);
        if (path.convert[best]) begin
          result[slot].stub = {1'b0, stub[30], stub[26:23], path.angle[best], stub[13:0]};
        end else begin
          result[slot].stub = {1'b1, stub[30:0]};
        end
      end
    end
    return result;
  endfunction

  function automatic logic [StubPositionW-1:0] position_of(stub_t stub);
    return {stub[22:16], stub[14]};
  endfunction

  // table image and scrubber reference
  logic [NumLinks-1:0][StubPositionW-1:0] coord_position_of_crossing;
  logic [MacroW-1:0] image[NumLinks][CoordDepth];
  int scrub_table;
  int scrub_entry;
  bit writeback_valid;
  int writeback_table;
  int writeback_entry;
  bit writeback_deferred;
  logic [MacroW-1:0] writeback_word;
  int scrub_read_cycle;
  bit status_latched;
  int status_table;
  int status_entry;
  int status_settle;

  // expectations
  path_t path_queue[$];
  frame_t frame_queue[$];
  int single_due[$];
  int double_due[$];
  edge_op_t previous_op;
  scrub_state_t before_scrub;
  int idle_edges;
  bit previous_free;
  bit previous_load;
  logic [MacroW-1:0] written_over;
  logic [NumLinks-1:0][StubPositionW-1:0] previous_position;

  // access port
  request_t requests[$];
  request_t active;
  bit active_valid;
  bit ack_seen;
  bit served;
  int served_cycle;
  bit served_write;
  logic [AngleW-1:0] expected_rdata;
  bit expected_rdata_error;
  bit ack_late_reported;

  // table macros found through their taps
  bit mapped;
  int tap_of_table[NumLinks];
  int table_of_tap[tb_coord_pkg::MaxTaps];
  int sram_of_table[NumLinks];

  // scrubber visits, for the visit bound
  int last_visit[NumLinks][CoordDepth];
  int extra_at_visit[NumLinks][CoordDepth];
  int interval_start;
  int extra_at_interval;
  int extra_total;
  logic [NumLinks-1:0] interval_mask;
  int worst_margin;

  // statistics and hooks
  int rows_checked;
  int converted_slots;
  int reserved_slots;
  int reads_checked;
  int writes_served;
  int writebacks;
  int writebacks_cancelled;
  int scrub_reads;
  int singles_seen;
  int doubles_seen;
  int singles_expected;
  int doubles_expected;
  int seu_seen;
  int seu_allowed_until;
  int path_meetings;
  bit found_valid;
  int found_table;
  int found_entry;
  int race_on_find;
  int race_table;
  int race_entry;
  int race_other_entry;
  int cycles_in_reset;
  int races_placed;
  int path_singles;
  int path_doubles;
  int check_free_edges;
  int check_free_accesses;
  int check_free_pending;
  int deferred_writebacks;
  int wrong_phases;
  int wrong_phase_ops;
  int displaced_angles;

  function automatic int lowest_enabled(logic [NumLinks-1:0] mask, int from);
    for (int link = from; link < NumLinks; link++) begin
      if (mask[link]) return link;
    end
    return None;
  endfunction

  // the visit bound of the current enable mask
  function automatic void close_interval();
    int enabled;
    enabled = $countones(interval_mask);
    if (enabled == 0 || !mapped) return;
    for (int link = 0; link < NumLinks; link++) begin
      if (interval_mask[link]) begin
        for (int entry = 0; entry < CoordDepth; entry++) begin
          int base;
          int base_extra;
          int allowed;
          if (last_visit[link][entry] >= interval_start) begin
            base = last_visit[link][entry];
            base_extra = extra_at_visit[link][entry];
          end else begin
            base = interval_start;
            base_extra = extra_at_interval;
          end
          allowed = CoordDepth * enabled + extra_total - base_extra;
          if (crossing - base > allowed) begin
            check(1'b0, $sformatf(
                  "table %0d entry %0d not visited for %0d crossings, bound %0d",
                  link,
                  entry,
                  crossing - base,
                  allowed
                  ));
            last_visit[link][entry] = crossing;
            extra_at_visit[link][entry] = extra_total;
          end
        end
      end
    end
  endfunction

  function automatic void open_interval(logic [NumLinks-1:0] mask);
    close_interval();
    interval_mask = mask;
    interval_start = crossing;
    extra_at_interval = extra_total;
  endfunction

  function automatic void note_visit(int link, int entry, int at);
    int base;
    int base_extra;
    int allowed;
    int enabled;
    enabled = $countones(interval_mask);
    if (last_visit[link][entry] >= interval_start) begin
      base = last_visit[link][entry];
      base_extra = extra_at_visit[link][entry];
    end else begin
      base = interval_start;
      base_extra = extra_at_interval;
    end
    allowed = CoordDepth * enabled + extra_total - base_extra;
    check(at - base <= allowed, $sformatf(
          "table %0d entry %0d visited after %0d crossings, bound %0d",
          link,
          entry,
          at - base,
          allowed
          ));
    if (allowed - (at - base) < worst_margin) worst_margin = allowed - (at - base);
    last_visit[link][entry] = at;
    extra_at_visit[link][entry] = extra_total;
  endfunction

  function automatic void unread_scrub();
    last_visit[previous_op.table_index][previous_op.entry] = before_scrub.last_visit;
    extra_at_visit[previous_op.table_index][previous_op.entry] = before_scrub.extra_at_visit;
    if (singles_expected != before_scrub.singles) void'(single_due.pop_back());
    if (doubles_expected != before_scrub.doubles) void'(double_due.pop_back());
    scrub_table = before_scrub.scrub_table;
    scrub_entry = before_scrub.scrub_entry;
    writeback_valid = before_scrub.writeback_valid;
    writeback_table = before_scrub.writeback_table;
    writeback_entry = before_scrub.writeback_entry;
    writeback_deferred = before_scrub.writeback_deferred;
    writeback_word = before_scrub.writeback_word;
    scrub_read_cycle = before_scrub.scrub_read_cycle;
    status_latched = before_scrub.status_latched;
    status_table = before_scrub.status_table;
    status_entry = before_scrub.status_entry;
    status_settle = before_scrub.status_settle;
    singles_expected = before_scrub.singles;
    doubles_expected = before_scrub.doubles;
    scrub_reads--;
  endfunction

  // the macro ports of the edge that ended the previous cycle against the reference
  function automatic void compare_edge();
    int active_taps[$];
    if (!mapped) return;
    for (int tap = 0; tap < tb_coord_pkg::paths.size(); tap++) begin
      if (tb_coord_pkg::enable[tap] && (tb_coord_pkg::write[tap] || tb_coord_pkg::read[tap])) begin
        active_taps.push_back(tap);
      end
    end
    if (trace && cycle >= trace_from) begin
      string line;
      line = $sformatf(
          "trace cycle %0d: %s t%0d e%0d free %0b load %0b req %0b ack %0b:",
          cycle - 1,
          previous_op.op.name(),
          previous_op.table_index,
          previous_op.entry,
          previous_free,
          previous_load,
          access.req,
          access.ack
      );
      foreach (active_taps[index]) begin
        line = {
          line,
          $sformatf(
              " %s%0d@%0d",
              tb_coord_pkg::write[active_taps[index]] ? "w" : "r",
              table_of_tap[active_taps[index]],
              tb_coord_pkg::address[active_taps[index]]
          )
        };
      end
      $display("%s", line);
    end
    if (previous_load) begin
      foreach (active_taps[index]) begin
        int tap;
        int link;
        tap  = active_taps[index];
        link = table_of_tap[tap];
        check(!tb_coord_pkg::write[tap], $sformatf("table %0d written at a row edge", link));
        check(tb_coord_pkg::address[tap] == previous_position[link], $sformatf(
              "table %0d read at entry %0d at a row edge, position %0d",
              link,
              tb_coord_pkg::address[tap],
              previous_position[link]
              ));
      end
      return;
    end
    if (!previous_free || previous_op.op == OpNone) begin
      foreach (active_taps[index]) begin
        int tap;
        tap = active_taps[index];
        check(1'b0, $sformatf(
              "table %0d %s entry %0d at an edge where the reference has no access",
              table_of_tap[tap],
              tb_coord_pkg::write[tap] ? "wrote" : "read",
              tb_coord_pkg::address[tap]
              ));
      end
      return;
    end
    // the design left idle a free edge at which the reference made a scrubber read or write-back
    if (previous_op.op inside {OpScrub, OpWriteBack} && active_taps.size() == 0) begin
      if (idle_edges == 0) begin
        $display("FAIL cycle %0d crossing %0d: no %s of table %0d entry %0d at a free edge %s",
                 cycle, crossing, previous_op.op.name(), previous_op.table_index,
                 previous_op.entry, "with no other access, counted once at the end");
      end
      idle_edges++;
      if (previous_op.op == OpScrub) begin
        unread_scrub();
      end else begin
        image[previous_op.table_index][previous_op.entry] = written_over;
        writeback_valid = 1'b1;
        writebacks--;
        extra_total--;
      end
      return;
    end
    begin
      int tap;
      bit write;
      tap   = tap_of_table[previous_op.table_index];
      write = previous_op.op inside {OpWrite, OpWriteBack};
      check(active_taps.size() == 1 && active_taps[0] == tap, $sformatf(
            "%s of table %0d entry %0d: %0d macros active, table %0d first",
            previous_op.op.name(),
            previous_op.table_index,
            previous_op.entry,
            active_taps.size(),
            active_taps.size() > 0 ? table_of_tap[active_taps[0]] : None
            ));
      if (tb_coord_pkg::enable[tap]) begin
        check(tb_coord_pkg::write[tap] == write && tb_coord_pkg::address[tap] == previous_op.entry,
              $sformatf(
              "%s of table %0d entry %0d seen as %s of entry %0d",
              previous_op.op.name(),
              previous_op.table_index,
              previous_op.entry,
              tb_coord_pkg::write[tap] ? "write" : "read",
              tb_coord_pkg::address[tap]
              ));
        if (write) begin
          logic [MacroW-1:0] merged;
          merged = (written_over & ~tb_coord_pkg::wmask[tap]) |
              (tb_coord_pkg::wdata[tap] & tb_coord_pkg::wmask[tap]);
          check(merged[CoordWordW-1:0] == previous_op.word[CoordWordW-1:0], $sformatf(
                "%s of table %0d entry %0d stored %h, expected %h",
                previous_op.op.name(),
                previous_op.table_index,
                previous_op.entry,
                merged[CoordWordW-1:0],
                previous_op.word[CoordWordW-1:0]
                ));
          check(merged[MacroW-1:CoordWordW] == '0, $sformatf(
                "%s of table %0d entry %0d left upper bits %h",
                previous_op.op.name(),
                previous_op.table_index,
                previous_op.entry,
                merged[MacroW-1:CoordWordW]
                ));
        end
      end
    end
  endfunction

  // One free edge: slow control first, then a pending write-back, then a scrubber read. An edge
  // that ends the check cycle of a scrubber read is left to slow control, and the outcome of the
  // check waits for the next free edge.
  function automatic edge_op_t free_edge();
    edge_op_t op;
    bit checking;
    op.op = OpNone;
    op.table_index = None;
    op.entry = None;
    op.word = '0;
    checking = scrub_read_cycle == cycle - 1;
    if (checking) check_free_edges++;
    if (access.req && !served) begin
      if (checking) check_free_accesses++;
      op.table_index = int'(access.table_index);
      op.entry = int'(access.entry);
      served = 1'b1;
      served_cycle = cycle;
      served_write = access.we;
      ack_late_reported = 1'b0;
      extra_total++;
      if (access.we) begin
        op.op   = OpWrite;
        op.word = MacroW'(access.wdata);
        writes_served++;
        if (writeback_valid && writeback_table == op.table_index &&
            writeback_entry == op.entry) begin
          writeback_valid = 1'b0;
          writeback_deferred = 1'b0;
          writebacks_cancelled++;
        end
      end else begin
        decoded_t decoded;
        op.op = OpRead;
        decoded = decode(image[op.table_index][op.entry]);
        expected_rdata = decoded.angle;
        expected_rdata_error = decoded.errors == 2;
        if (decoded.errors == 2) expected_rdata = image[op.table_index][op.entry][AngleW-1:0];
      end
      if (op.entry == int'(coord_position_of_crossing[op.table_index])) path_meetings++;
      written_over = image[op.table_index][op.entry];
      if (access.we) image[op.table_index][op.entry] = op.word;
    end else if (writeback_valid && !checking) begin
      op.op = OpWriteBack;
      op.table_index = writeback_table;
      op.entry = writeback_entry;
      op.word = writeback_word;
      written_over = image[op.table_index][op.entry];
      image[op.table_index][op.entry] = op.word;
      writeback_valid = 1'b0;
      if (writeback_deferred) deferred_writebacks++;
      writeback_deferred = 1'b0;
      writebacks++;
      extra_total++;
    end else if (cfg.coord_enable != '0 && !checking) begin
      int link;
      decoded_t decoded;
      before_scrub.scrub_table = scrub_table;
      before_scrub.scrub_entry = scrub_entry;
      before_scrub.writeback_valid = writeback_valid;
      before_scrub.writeback_table = writeback_table;
      before_scrub.writeback_entry = writeback_entry;
      before_scrub.writeback_deferred = writeback_deferred;
      before_scrub.writeback_word = writeback_word;
      before_scrub.scrub_read_cycle = scrub_read_cycle;
      before_scrub.status_latched = status_latched;
      before_scrub.status_table = status_table;
      before_scrub.status_entry = status_entry;
      before_scrub.status_settle = status_settle;
      before_scrub.singles = singles_expected;
      before_scrub.doubles = doubles_expected;
      link = lowest_enabled(cfg.coord_enable, scrub_table);
      if (link == None) begin
        scrub_entry = (scrub_entry + 1) % CoordDepth;
        link = lowest_enabled(cfg.coord_enable, 0);
      end
      before_scrub.last_visit = last_visit[link][scrub_entry];
      before_scrub.extra_at_visit = extra_at_visit[link][scrub_entry];
      op.op = OpScrub;
      op.table_index = link;
      op.entry = scrub_entry;
      scrub_read_cycle = cycle;
      scrub_reads++;
      scrub_table = link + 1;
      if (scrub_table == NumLinks) begin
        scrub_table = 0;
        scrub_entry = (scrub_entry + 1) % CoordDepth;
      end
      // A read at a wrong-phase edge takes the place of the read at the next first edge, which
      // ends its check cycle, so it is counted in the next crossing.
      if (mapped) note_visit(link, op.entry, path_queue.size() > 0 ? crossing + 1 : crossing);
      decoded = decode(image[link][op.entry]);
      if (decoded.errors != 0) begin
        found_valid = 1'b1;
        found_table = link;
        found_entry = op.entry;
        writeback_valid = 1'b1;
        writeback_table = link;
        writeback_entry = op.entry;
        writeback_deferred = 1'b0;
      end
      if (decoded.errors == 1) begin
        writeback_word = MacroW'(image[link][op.entry][CoordWordW-1:0]) ^ (MacroW'(1) << decoded.located);
        single_due.push_back(cycle);
        singles_expected++;
      end else if (decoded.errors == 2) begin
        writeback_word = encode(AngleReserved);
        double_due.push_back(cycle);
        doubles_expected++;
        if (trace)
          $display("trace cycle %0d: double at table %0d entry %0d", cycle, link, op.entry);
        if (!status_latched) begin
          status_latched = 1'b1;
          status_table   = link;
          status_entry   = op.entry;
          status_settle  = cycle + EventLatency + 1;
        end
      end
    end
    if (checking && writeback_valid) begin
      writeback_deferred = 1'b1;
      check_free_pending++;
    end
    return op;
  endfunction

  function automatic void check_events();
    if (ecc_single) begin
      singles_seen++;
      if (single_due.size() > 0 && cycle > single_due[0] && cycle <= single_due[0] + EventLatency)
      begin
        void'(single_due.pop_front());
        passed++;
      end else begin
        check(1'b0, "corrected event without a scrubber read that found a single error");
      end
    end
    if (ecc_double) begin
      if (trace) $display("trace cycle %0d: uncorrectable event", cycle);
      doubles_seen++;
      if (double_due.size() > 0 && cycle > double_due[0] && cycle <= double_due[0] + EventLatency)
      begin
        void'(double_due.pop_front());
        passed++;
      end else begin
        check(1'b0, "uncorrectable event without a scrubber read that found a double error");
      end
    end
    while (single_due.size() > 0 && cycle >= single_due[0] + EventLatency) begin
      check(1'b0, $sformatf("corrected event of the read in cycle %0d missing", single_due[0]));
      void'(single_due.pop_front());
    end
    while (double_due.size() > 0 && cycle >= double_due[0] + EventLatency) begin
      check(1'b0, $sformatf("uncorrectable event of the read in cycle %0d missing", double_due[0]));
      void'(double_due.pop_front());
    end
  endfunction

  function automatic void reset_reference();
    scrub_table = 0;
    scrub_entry = 0;
    scrub_read_cycle = None;
    writeback_valid = 1'b0;
    writeback_deferred = 1'b0;
    status_latched = 1'b0;
    status_table = 0;
    status_entry = 0;
    status_settle = cycle + 2;
    path_queue.delete();
    frame_queue.delete();
    singles_expected -= single_due.size();
    doubles_expected -= double_due.size();
    single_due.delete();
    double_due.delete();
    served = 1'b0;
  endfunction

  logic reset_q;

  // reference and checks, in the middle of every cycle
  always @(negedge clk) begin
    edge_op_t op;
    found_valid = 1'b0;
    if (timing.xing && rst_n) crossing++;
    compare_edge();
    op.op = OpNone;

    if (!rst_n) begin
      cycles_in_reset++;
      if (!reset_q) begin
        check(!access.ack && !ecc_single && !ecc_double && !frame_strobe,
              "outputs active in reset");
      end
      if (reset_q != rst_n) open_interval('0);
      reset_reference();
      previous_free = 1'b0;
      previous_load = 1'b0;
    end else begin
      if (!reset_q) begin
        check(!access.status_latched && access.status_table == '0 && access.status_entry == '0,
              "status not clear after reset");
      end

      // events, status and the voter report
      check_events();
      if (cycle >= status_settle) begin
        if (access.status_latched != status_latched || (status_latched &&
            (int'(access.status_table) != status_table || int'(access.status_entry) != status_entry)))
        begin
          check(1'b0, $sformatf(
                "status %0b table %0d entry %0d, expected %0b table %0d entry %0d",
                access.status_latched,
                access.status_table,
                access.status_entry,
                status_latched,
                status_table,
                status_entry
                ));
          status_settle = cycle + 1000;
        end
      end
      if (seu) seu_seen++;
      if (cycle > seu_allowed_until) check(!seu, "voter mismatch reported with no upset");

      // row on display: the entries and enables taken at the row edge
      if (aligned.strobe) begin
        path_t  path;
        frame_t expected;
        if (path_queue.size() == 0) begin
          check(1'b0, "row strobe without a row edge");
        end else begin
          path = path_queue.pop_front();
          for (int link = 0; link < NumLinks; link++) begin
            if (path.convert[link] && mapped)
              check(
                  coord.angle[link] == path.angle[link], $sformatf(
                  "angle of link %0d is %h, expected %h", link, coord.angle[link], path.angle[link]
                  ));
          end
          check(coord.convert == path.convert, $sformatf(
                "convert %h, expected %h", coord.convert, path.convert));
          expected.frame = reference_frame(aligned.row, path);
          expected.due   = cycle + 1;
          frame_queue.push_back(expected);
          for (int slot = 0; slot < NumSlots; slot++) begin
            if (expected.frame[slot].valid && !expected.frame[slot].stub[31]) begin
              converted_slots++;
              if (expected.frame[slot].stub[PayloadKeptW+:AngleW] == AngleReserved) begin
                reserved_slots++;
              end
            end
          end
        end
      end
      if (frame_strobe) begin
        if (frame_queue.size() == 0 || frame_queue[0].due != cycle) begin
          check(1'b0, "frame strobe without a row one cycle earlier");
        end else begin
          frame_t expected;
          expected = frame_queue.pop_front();
          check(frame == expected.frame, $sformatf("frame %h, expected %h", frame, expected.frame));
          rows_checked++;
        end
      end
      while (frame_queue.size() > 0 && frame_queue[0].due < cycle) begin
        check(1'b0, "frame strobe missing");
        void'(frame_queue.pop_front());
      end

      // the edge at the end of this cycle
      if (access.status_clear) begin
        if (trace) $display("trace cycle %0d: status clear", cycle);
        status_latched = 1'b0;
        status_settle  = cycle + 1;
      end
      previous_free = (timing.xing || !timing.phase) && !coord.load;
      previous_load = coord.load;
      previous_position = coord.position;
      if ((timing.xing || !timing.phase) && !coord.load) begin
        op = free_edge();
        // A free edge before the strobe of a loaded row comes only from a wrong phase in the third
        // cycle of a stretched crossing. A read there replaces the entry on that macro's output,
        // which the path decodes in the strobe cycle, and a write leaves the output as it was.
        if (path_queue.size() > 0 && op.op != OpNone) begin
          wrong_phase_ops++;
          if (op.op inside {OpRead, OpScrub}) begin
            path_queue[path_queue.size()-1].angle[op.table_index] =
                path_angle(image[op.table_index][op.entry]);
            displaced_angles++;
          end
        end
      end
      if (coord.load) begin
        path_t path;
        for (int link = 0; link < NumLinks; link++) begin
          int errors;
          path.angle[link] = path_angle(image[link][coord.position[link]]);
          errors = errors_of(link, int'(coord.position[link]));
          if (cfg.coord_enable[link] && errors == 1) path_singles++;
          if (cfg.coord_enable[link] && errors == 2) path_doubles++;
        end
        path.convert = cfg.coord_enable;
        path_queue.push_back(path);
      end

      // acknowledge and read-back
      if (access.ack) begin
        if (!access.req || !served) begin
          check(1'b0, "acknowledge of a request not yet served at a free edge");
        end else begin
          check(cycle - served_cycle <= AckLatency, $sformatf(
                "acknowledge %0d cycles after the access", cycle - served_cycle));
          if (!served_write) begin
            check(access.rdata == expected_rdata && access.rdata_error == expected_rdata_error,
                  $sformatf(
                  "read of table %0d entry %0d gave %h/%0b, expected %h/%0b",
                  access.table_index,
                  access.entry,
                  access.rdata,
                  access.rdata_error,
                  expected_rdata,
                  expected_rdata_error
                  ));
            reads_checked++;
          end
        end
        served   = 1'b0;
        ack_seen = 1'b1;
      end else if (served && cycle - served_cycle > AckLatency && !ack_late_reported) begin
        check(1'b0, "no acknowledge");
        ack_late_reported = 1'b1;
      end
    end
    previous_op = op;
    reset_q <= rst_n;

    // a request armed to race the write-back of the entry just found
    if (found_valid && race_on_find != RaceOff && found_table == race_table &&
        found_entry == race_entry) begin
      request_t request;
      request.we = 1'b1;
      request.table_index = found_table;
      request.entry = race_on_find == RaceSameEntry ? found_entry : race_other_entry;
      request.wdata = AngleW'($urandom());
      request.flips = '0;
      request.raise = RaiseAny;
      requests.push_front(request);
      race_on_find = RaceOff;
      races_placed++;
    end
  end

  // stimulus: one cycle of timing, row register and access port
  aligned_row_t row_loading;
  kind_e row_kind;
  int middle_loads;
  int late_rows;
  aligned_row_t row_shown;
  bit row_loaded;

  function automatic bit raise_matches(raise_e raise, kind_e kind);
    case (raise)
      RaiseXing: return kind == KindXing;
      RaiseMiddle: return kind == KindMiddle;
      RaiseLast: return kind inside {KindLast, KindWrongLast};
      default: return 1'b1;
    endcase
  endfunction

  task automatic drive_cycle(kind_e kind);
    bit loading;
    timing.xing <= kind == KindXing;
    timing.phase <= kind == KindLast || kind == KindIdle;
    aligned.strobe <= kind == KindXing && row_loaded;
    if (kind == KindXing && row_loaded) begin
      aligned.row <= row_shown;
      aligned.bx  <= BxW'(crossing);
    end
    if (kind == KindXing) row_loaded = 1'b0;
    loading = kind == row_kind;
    coord.load <= loading;
    if (loading) begin
      for (int link = 0; link < NumLinks; link++) begin
        coord.position[link] <= position_of(row_loading[link].stub);
      end
      row_shown  = row_loading;
      row_loaded = 1'b1;
    end else begin
      coord.position <= {$urandom(), $urandom(), $urandom(), $urandom()};
    end
    if (kind == KindIdle) row_loaded = 1'b0;

    // request held until acknowledged
    if (active_valid && ack_seen) active_valid = 1'b0;
    ack_seen = 1'b0;
    if (!active_valid && requests.size() > 0 && raise_matches(requests[0].raise, kind)) begin
      active = requests.pop_front();
      active_valid = 1'b1;
    end
    access.req <= active_valid;
    if (active_valid) begin
      access.we <= active.we;
      access.table_index <= LinkIdxW'(active.table_index);
      access.entry <= CoordAddrW'(active.entry);
      access.wdata <= CoordWordW'(encode(active.wdata)) ^ active.flips;
    end else begin
      access.we <= $urandom_range(1);
      access.wdata <= CoordWordW'($urandom());
    end
    @(posedge clk);
    access.status_clear <= 1'b0;
  endtask

  // rows: word status at random, and about a third of the positions from a short hot list
  int hot_list[$];

  function automatic aligned_row_t random_row();
    aligned_row_t row;
    for (int link = 0; link < NumLinks; link++) begin
      int pick;
      pick = $urandom_range(7);
      row[link].status = pick < 4 ? StatusValid : pick < 6 ? StatusEmpty :
          pick < 7 ? StatusErrored : StatusMasked;
      row[link].stub = $urandom();
      if (hot_list.size() > 0 && $urandom_range(2) == 0) begin
        int hot;
        hot = hot_list[$urandom_range(hot_list.size()-1)];
        if (hot / CoordDepth == link || $urandom_range(1) == 0) begin
          row[link].stub[22:16] = 7'((hot % CoordDepth) >> 1);
          row[link].stub[14] = hot[0];
        end
      end
      if (row[link].status == StatusMasked) row[link].stub = '0;
    end
    return row;
  endfunction

  logic [NumLinks-1:0] next_enable;
  bit enable_pending;

  task automatic set_enable(logic [NumLinks-1:0] mask);
    next_enable = mask;
    enable_pending = 1'b1;
  endtask

  // one crossing of two or three cycles, with an optional access placed against its own row
  task automatic run_crossing(int cycles = 2, race_e race = RaceNone, bit late_row = 1'b0,
                              bit wrong_phase = 1'b0);
    row_loading = random_row();
    for (int link = 0; link < NumLinks; link++) begin
      coord_position_of_crossing[link] = position_of(row_loading[link].stub);
    end
    if (enable_pending) begin
      cfg.coord_enable <= next_enable;
      enable_pending = 1'b0;
      open_interval(next_enable);
    end
    if (race != RaceNone && !active_valid && requests.size() == 0) begin
      request_t request;
      int link;
      link = $urandom_range(NumLinks - 1);
      request.we = race != RaceReadInXing;
      request.table_index = link;
      request.entry = int'(coord_position_of_crossing[link]);
      request.wdata = AngleW'($urandom());
      request.flips = '0;
      request.raise = race == RaceWriteInMiddle ? RaiseMiddle :
          race == RaceWriteInLast ? RaiseLast : RaiseXing;
      if (race == RaceWriteInMiddle) cycles = 3;
      requests.push_back(request);
    end
    // The aligner loads its row in the cycle after the first, the middle cycle of a stretched
    // crossing, and the row then waits through the third cycle. A few stretched crossings load it
    // in their third cycle instead, as after a wrong phase, so the middle edge is free and ends
    // the check cycle of a read made at the first edge.
    if (race == RaceWriteInMiddle || $urandom_range(LateRowOneIn - 1) == 0) late_row = 1'b1;
    row_kind = cycles == 3 && !late_row ? KindMiddle : KindLast;
    if (cycles == 3 && row_kind == KindMiddle) middle_loads++;
    if (cycles == 3 && row_kind == KindLast) late_rows++;
    // a wrong phase in the third cycle makes its end a free edge while the row waits
    if ($urandom_range(WrongPhaseOneIn - 1) == 0) wrong_phase = 1'b1;
    wrong_phase = wrong_phase && row_kind == KindMiddle;
    if (wrong_phase) wrong_phases++;
    drive_cycle(KindXing);
    if (cycles == 3) drive_cycle(KindMiddle);
    drive_cycle(wrong_phase ? KindWrongLast : KindLast);
    row_kind = KindLast;
  endtask

  task automatic run(int count, int stretch_one_in = 30);
    repeat (count) run_crossing(($urandom_range(stretch_one_in - 1) == 0) ? 3 : 2);
  endtask

  task automatic drain();
    while (requests.size() > 0 || active_valid) run_crossing();
    run(2);
  endtask

  // flips upsets the code word that the access port holds for the write
  task automatic write_entry(int link, int entry, logic [AngleW-1:0] angle,
                             logic [CoordWordW-1:0] flips = '0);
    request_t request;
    request.we = 1'b1;
    request.table_index = link;
    request.entry = entry;
    request.wdata = angle;
    request.flips = flips;
    request.raise = RaiseAny;
    requests.push_back(request);
  endtask

  task automatic read_entry(int link, int entry);
    request_t request;
    request.we = 1'b0;
    request.table_index = link;
    request.entry = entry;
    request.wdata = '0;
    request.flips = '0;
    request.raise = RaiseAny;
    requests.push_back(request);
  endtask

  // core reset of the given length in cycles, then idle cycles as the timing unit acquires
  task automatic core_reset(int cycles, int idle_cycles);
    rst_n <= 1'b0;
    active_valid = 1'b0;
    requests.delete();
    cfg.coord_enable <= '0;
    enable_pending = 1'b0;
    drive_cycle(KindIdle);
    repeat (cycles - 1) drive_cycle(KindIdle);
    rst_n <= 1'b1;
    repeat (idle_cycles) drive_cycle(KindIdle);
  endtask

  // upsets of stored bits, deposited just after an edge
  task automatic upset(int link, int entry, int bit_index);
    #1;
    sey_sram_model_pkg::flip(sram_of_table[link], entry, bit_index);
    image[link][entry][bit_index] = ~image[link][entry][bit_index];
  endtask

  function automatic int errors_of(int link, int entry);
    decoded_t decoded;
    decoded = decode(image[link][entry]);
    return decoded.errors;
  endfunction

  // one or two flipped bits of the code word in an entry that is clean and not waiting for a
  // write-back
  task automatic plant(int link, int entry, int count);
    int first;
    int second;
    first = $urandom_range(CoordWordW - 1);
    do second = $urandom_range(CoordWordW - 1); while (second == first);
    upset(link, entry, first);
    if (count == 2) upset(link, entry, second);
  endtask

  function automatic bit clean_entry(int link, int entry);
    return errors_of(link, entry) == 0 &&
        !(writeback_valid && writeback_table == link && writeback_entry == entry);
  endfunction

  // the macro contents against the image
  task automatic compare_tables(string when);
    logic [63:0] contents[];
    int differences;
    differences = 0;
    for (int link = 0; link < NumLinks; link++) begin
      sey_sram_model_pkg::dump(sram_of_table[link], contents);
      for (int entry = 0; entry < CoordDepth; entry++) begin
        if (contents[entry][MacroW-1:0] != image[link][entry]) differences++;
      end
    end
    check(differences == 0, $sformatf(
          "%s: %0d table words differ from the reference", when, differences));
  endtask

  // finds the macro of each table by its contents after the first load
  task automatic map_macros();
    logic [63:0] contents[];
    int found;
    found = 0;
    for (int tap = 0; tap < tb_coord_pkg::MaxTaps; tap++) table_of_tap[tap] = None;
    for (int link = 0; link < NumLinks; link++) begin
      tap_of_table[link]  = None;
      sram_of_table[link] = None;
    end
    for (int id = 0; id < sey_sram_model_pkg::paths.size(); id++) begin
      if (sey_sram_model_pkg::words[id] == CoordDepth && sey_sram_model_pkg::bits[id] == MacroW)
      begin
        sey_sram_model_pkg::dump(id, contents);
        for (int link = 0; link < NumLinks; link++) begin
          bit same;
          same = 1'b1;
          for (int entry = 0; entry < CoordDepth; entry++) begin
            if (contents[entry][CoordWordW-1:0] != image[link][entry][CoordWordW-1:0]) same = 1'b0;
          end
          if (same && sram_of_table[link] == None) begin
            string prefix;
            sram_of_table[link] = id;
            found++;
            prefix = sey_sram_model_pkg::paths[id];
            prefix = prefix.substr(0, prefix.len() - 1 - 7);
            for (int tap = 0; tap < tb_coord_pkg::paths.size(); tap++) begin
              string tap_prefix;
              tap_prefix = tb_coord_pkg::paths[tap];
              tap_prefix = tap_prefix.substr(0, tap_prefix.len() - 1 - 12);
              if (tap_prefix == prefix) begin
                tap_of_table[link] = tap;
                table_of_tap[tap]  = link;
              end
            end
            check(tap_of_table[link] != None, $sformatf("no tap on the macro of table %0d", link));
            for (int entry = 0; entry < CoordDepth; entry++) begin
              check(contents[entry][MacroW-1:CoordWordW] == '0, $sformatf(
                    "table %0d entry %0d upper bits %h after a write",
                    link,
                    entry,
                    contents[entry][MacroW-1:CoordWordW]
                    ));
              image[link][entry] = contents[entry][MacroW-1:0];
            end
          end
        end
      end
    end
    check(found == NumLinks, $sformatf("%0d of %0d table macros found", found, NumLinks));
    mapped = found == NumLinks && tb_coord_pkg::paths.size() == NumLinks;
    check(mapped, $sformatf("%0d taps for %0d tables", tb_coord_pkg::paths.size(), NumLinks));
  endtask

  // waits, in crossings, until the scrubber has found and handled every error it will
  task automatic settle(int extra = 80);
    int enabled;
    enabled = $countones(cfg.coord_enable);
    run(CoordDepth * enabled + extra);
  endtask

  // a double error read before the crossing of the clear stays cleared, even when its event is late
  task automatic clear_status();
    access.status_clear <= 1'b1;
    run_crossing();
  endtask

  // events of the last reads may still be on their way
  task automatic expect_counts(string when, int singles, int doubles);
    int reference_singles;
    int reference_doubles;
    reference_singles = singles_expected - single_due.size();
    reference_doubles = doubles_expected - double_due.size();
    check(singles_seen == reference_singles && doubles_seen == reference_doubles, $sformatf(
          "%s: events %0d/%0d, reference %0d/%0d",
          when,
          singles_seen,
          doubles_seen,
          reference_singles,
          reference_doubles
          ));
    if (singles >= 0) begin
      check(
          singles_seen == singles && doubles_seen == doubles, $sformatf(
          "%s: events %0d/%0d, planted %0d/%0d", when, singles_seen, doubles_seen, singles, doubles
          ));
    end
  endtask

  `include "tb_coord_cases.svh"

endmodule
