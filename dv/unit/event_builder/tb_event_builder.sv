module tb_event_builder;
  import sey_pkg::*;

  localparam int WatchdogCycles = 2_000_000;
  localparam int DrainCycles = 200_000;
  localparam logic [EvtW-1:0] EvtMask = '1;

  import "DPI-C" function int unsigned tb_crc32_word(
    input int unsigned crc,
    input int unsigned word
  );

  logic               clk;
  logic               rst_n;
  logic [StreamW-1:0] tdata;
  logic               tvalid;
  logic               tready;
  logic               tlast;
  return_e            tkind;
  logic               truncated;
  logic               desc_error;
  logic               evt_mismatch;
  logic               seu;

  sey_cfg_if cfg ();
  sey_ebuf_if ebuf ();
  sey_frag_if frag ();

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  sey_event_builder u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg            (cfg),
      .ebuf          (ebuf),
      .frag          (frag),
      .truncated_o   (truncated),
      .desc_error_o  (desc_error),
      .evt_mismatch_o(evt_mismatch),
      .seu_o         (seu)
  );

  assign tdata = frag.data;
  assign tvalid = frag.valid;
  assign tlast = frag.last;
  assign tkind = frag.kind;
  assign frag.ready = tready;

  // transactions

  // run is the entry kind that the queue keeps apart from the descriptor words
  typedef struct {
    desc_t desc;
    bit    error;
    bit    run;
  } desc_entry_t;

  typedef struct {
    bit                  is_xing;
    bit                  last;
    logic [StreamW-1:0]  data;
    bit                  errored;
    logic [LinkIdxW-1:0] link;
    bit                  ring_error;
  } item_t;

  typedef struct {
    logic [StreamW-1:0] data;
    bit                 last;
    return_e            kind;
  } beat_t;

  desc_entry_t desc_q                 [$];
  item_t       item_q                 [$];
  beat_t       expect_q               [$];

  // reference model of the fragment format

  int          model_own;
  int          model_restarts;
  int          restart_value = -1;
  int          window_limit = -1;
  int          window_ring_errors = 0;
  int          expect_fragments;
  int          expect_truncated;
  int          expect_desc_errors;
  int          expect_mismatches;
  int          expect_words;

  function automatic int limit_active();
    if (cfg.trunc_limit == 0) return 1;
    if (cfg.trunc_limit > TruncMax) return TruncMax;
    return int'(cfg.trunc_limit);
  endfunction

  function automatic int window_active();
    if (cfg.window == 0) return 1;
    if (cfg.window > WindowMax) return WindowMax;
    return int'(cfg.window);
  endfunction

  // restart count of a descriptor: mostly the one before, now and then a step or a jump
  function automatic logic [RestartsW-1:0] next_restarts(int evt_mode);
    if (evt_mode == 2 || $urandom_range(0, 9) == 0) return RestartsW'($urandom());
    return RestartsW'(model_restarts);
  endfunction

  // words of one fragment, trailer included, with the CRC from zlib, all of one return kind
  function automatic void expect_fragment(logic [StreamW-1:0] words[$], logic [FlagsW-1:0] flags,
                                          return_e kind);
    int unsigned crc;
    int count;
    count = words.size() + TrailerWords;
    words.push_back({TrailerTag, flags, 8'h00, WordCountW'(count)});
    crc = 0;
    foreach (words[index]) crc = tb_crc32_word(crc, words[index]);
    words.push_back(crc);
    foreach (words[index])
    expect_q.push_back('{data: words[index], last: index == words.size() - 1, kind: kind});
    expect_fragments++;
    expect_words += words.size();
    if (flags[FlagTruncated]) expect_truncated++;
  endfunction

  // link status per row: 0 empty, 1 valid, 2 errored, 3 masked
  typedef logic [1:0] row_status_t[NumLinks];

  function automatic void add_window(int rows, int stubs_wanted, bit stale, int evt_mode);
    row_status_t status[WindowMax];
    row_status_t sent_status[WindowMax];
    bit ring_row[WindowMax];
    logic [StubW-1:0] stub[WindowMax][NumLinks];
    window_desc_t window;
    desc_entry_t entry;
    logic [StreamW-1:0] words[$];
    logic [FlagsW-1:0] flags;
    logic [FlagsW-1:0] trailer_flags;
    int stubs;
    int sent;
    int limit;
    int evt;
    bit mismatch;

    // contents, with exactly stubs_wanted stub words when it is not negative
    for (int row = 0; row < rows; row++) begin
      for (int link = 0; link < NumLinks; link++) begin
        int roll;
        roll = $urandom_range(0, 99);
        if (stubs_wanted < 0) begin
          status[row][link] = (roll < 40) ? 2'd1 : (roll < 48) ? 2'd2 : (roll < 55) ? 2'd3 : 2'd0;
        end else begin
          status[row][link] = (roll < 10) ? 2'd3 : 2'd0;
        end
        stub[row][link] = $urandom();
      end
    end
    if (stubs_wanted >= 0) begin
      int placed;
      placed = 0;
      while (placed < stubs_wanted) begin
        int row;
        int link;
        row  = $urandom_range(0, rows - 1);
        link = $urandom_range(0, NumLinks - 1);
        if (status[row][link] == 2'd0 || status[row][link] == 2'd3) begin
          status[row][link] = ($urandom_range(0, 3) == 0) ? 2'd2 : 2'd1;
          placed++;
        end
      end
    end

    // descriptor
    window = '0;
    window.bx = BxW'($urandom_range(0, 4094));
    window.start = RingAddrW'($urandom());
    window.rows = WindowW'(rows);
    window.stale = stale;
    limit = (window_limit > 0) ? window_limit : limit_active();
    window.trunc_limit = StubCountW'(limit);
    stubs = 0;
    for (int row = 0; row < rows; row++) begin
      for (int link = 0; link < NumLinks; link++) begin
        if (status[row][link] == 2'd2) window.error_summary[link] = 1'b1;
        if (status[row][link] == 2'd3) window.link_mask[link] = 1'b1;
        if (status[row][link] == 2'd1 || status[row][link] == 2'd2) stubs++;
      end
    end
    window.stub_count = StubCountW'(stubs);

    evt = model_own;
    mismatch = 0;
    entry.error = 0;
    entry.run = 0;
    entry.desc.is_run = 1'b0;
    entry.desc.evt_restart = evt_mode == 2;
    entry.desc.restarts = next_restarts(evt_mode);
    model_restarts = int'(entry.desc.restarts);
    if (evt_mode == 1) begin
      evt = (model_own + $urandom_range(1, 1000)) & EvtMask;
      mismatch = 1;
    end else if (evt_mode == 2) begin
      evt = (restart_value >= 0) ?
          restart_value : ($urandom_range(0, 1) == 0) ? 0 : $urandom() & EvtMask;
    end
    entry.desc.evt  = EvtW'(evt);
    entry.desc.body = window;
    desc_q.push_back(entry);

    // words that fail to decode in the ring arrive errored, after the descriptor was written
    sent_status = status;
    ring_row = '{default: 0};
    repeat (window_ring_errors) begin
      int row;
      row = $urandom_range(0, rows - 1);
      sent_status[row][$urandom_range(0, NumLinks-1)] = 2'd2;
      ring_row[row] = 1;
    end

    // items
    for (int row = 0; row < rows; row++) begin
      logic [NumLinks-1:0] valid;
      logic [NumLinks-1:0] errored;
      for (int link = 0; link < NumLinks; link++) begin
        valid[link]   = sent_status[row][link] == 2'd1;
        errored[link] = sent_status[row][link] == 2'd2;
      end
      item_q.push_back('{is_xing: 1, last: 0, data: {valid, errored}, errored: 0, link: 0,
                       ring_error: ring_row[row]});
      for (int link = 0; link < NumLinks; link++) begin
        if (valid[link] || errored[link]) begin
          item_q.push_back('{is_xing: 0, last: 0, data: stub[row][link], errored: errored[link],
                           link: LinkIdxW'(link), ring_error: 0});
        end
      end
    end
    item_q[item_q.size()-1].last = 1;

    // expected fragment
    flags = '0;
    flags[FlagRestartsLo+:RestartsW] = entry.desc.restarts;
    flags[FlagTruncated] = stubs > limit;
    flags[FlagEvtMismatch] = mismatch;
    flags[FlagStale] = stale;
    words.push_back({HeaderTag, WindowW'(rows), EvtW'(evt)});
    words.push_back({window.error_summary, 4'h0, window.bx});
    words.push_back({window.link_mask, flags, window.stub_count});
    trailer_flags = flags;
    sent = 0;
    for (int row = 0; row < rows; row++) begin
      logic [NumLinks-1:0] valid;
      logic [NumLinks-1:0] errored;
      logic [StubW-1:0] kept[$];
      for (int link = 0; link < NumLinks; link++) begin
        valid[link]   = sent_status[row][link] == 2'd1;
        errored[link] = sent_status[row][link] == 2'd2;
        if (valid[link] || errored[link]) begin
          if (sent < limit) begin
            kept.push_back(stub[row][link]);
            sent++;
          end else begin
            valid[link] = 1'b1;
            errored[link] = 1'b1;
            trailer_flags[FlagTruncated] = 1'b1;
          end
        end
      end
      words.push_back({valid, errored});
      foreach (kept[index]) words.push_back(kept[index]);
      if (ring_row[row]) trailer_flags[FlagRingError] = 1'b1;
    end
    expect_fragment(words, trailer_flags, ReturnCredit);
    if (mismatch) expect_mismatches++;
    model_own = (evt + 1) & EvtMask;
  endfunction

  function automatic void add_run(int count, int evt_mode);
    desc_entry_t entry;
    logic [FlagsW-1:0] flags;
    int evt;
    int rows;
    bit mismatch;
    evt = model_own;
    mismatch = 0;
    if (evt_mode == 1) begin
      evt = (model_own + $urandom_range(1, 1000)) & EvtMask;
      mismatch = 1;
    end else if (evt_mode == 2) begin
      evt = 0;
    end
    entry.error = 0;
    entry.run = 1;
    entry.desc.is_run = 1'b1;
    entry.desc.evt_restart = evt_mode == 2;
    entry.desc.restarts = next_restarts(evt_mode);
    model_restarts = int'(entry.desc.restarts);
    entry.desc.evt = EvtW'(evt);
    // the window size of the run comes from the descriptor, and the bits above it carry nothing
    rows = $urandom_range(1, WindowMax);
    entry.desc.body = {$urandom(), $urandom(), $urandom()};
    entry.desc.body[RunDescW-1:0] = run_desc_t'{rows: WindowW'(rows), count: RunCountW'(count)};
    desc_q.push_back(entry);
    for (int event_index = 0; event_index < count; event_index++) begin
      logic [StreamW-1:0] words[$];
      flags = '0;
      flags[FlagRestartsLo+:RestartsW] = entry.desc.restarts;
      flags[FlagLost] = 1'b1;
      flags[FlagEvtMismatch] = mismatch && event_index == 0;
      words.push_back({HeaderTag, WindowW'(rows), EvtW'(evt + event_index)});
      words.push_back({16'h0000, 4'h0, BxUnknown});
      words.push_back({16'h0000, flags, 8'h00});
      expect_fragment(words, flags, (event_index == count - 1) ? ReturnRun : ReturnNone);
    end
    if (mismatch) expect_mismatches++;
    model_own = (evt + count) & EvtMask;
  endfunction

  // the fragment returns the entry of its kind, and keeps the restart count of the one before
  function automatic void add_desc_error();
    desc_entry_t entry;
    logic [FlagsW-1:0] flags;
    logic [StreamW-1:0] words[$];
    entry.error = 1;
    entry.run = $urandom_range(0, 3) == 0;
    entry.desc = {$urandom(), $urandom(), $urandom(), $urandom()};
    desc_q.push_back(entry);
    flags = '0;
    flags[FlagRestartsLo+:RestartsW] = RestartsW'(model_restarts);
    flags[FlagDescError] = 1'b1;
    words.push_back({HeaderTag, WindowW'(window_active()), EvtW'(model_own)});
    words.push_back({16'h0000, 4'h0, BxUnknown});
    words.push_back({16'h0000, flags, 8'h00});
    expect_fragment(words, flags, entry.run ? ReturnRun : ReturnCredit);
    expect_desc_errors++;
    model_own = (model_own + 1) & EvtMask;
  endfunction

  function automatic void add_random(int count);
    for (int index = 0; index < count; index++) begin
      int roll;
      int evt_mode;
      roll = $urandom_range(0, 99);
      evt_mode = ($urandom_range(0, 19) == 0) ? 1 : ($urandom_range(0, 19) == 0) ? 2 : 0;
      if (roll < 75) begin
        int rows;
        rows = $urandom_range(1, WindowMax);
        window_limit = ($urandom_range(0, 1) == 0) ? $urandom_range(1, TruncMax) : -1;
        add_window(rows, ($urandom_range(0, 3) == 0) ? $urandom_range(0, rows * NumLinks) : -1,
                   $urandom_range(0, 9) == 0, evt_mode);
        window_limit = -1;
      end else if (roll < 92) begin
        add_run($urandom_range(1, 6), evt_mode);
      end else begin
        add_desc_error();
      end
    end
  endfunction

  // event buffer side and stream sink

  bit driver_run;
  int desc_gap_percent;
  int item_gap_percent;
  int tready_low_percent;
  longint cycle;

  always @(posedge clk) begin
    bit taken;
    cycle <= cycle + 1;

    // descriptors
    taken = ebuf.desc_valid && ebuf.desc_ready;
    if (taken && desc_q.size() > 0) void'(desc_q.pop_front());
    if (!driver_run) begin
      ebuf.desc_valid <= 1'b0;
    end else if (!ebuf.desc_valid || taken) begin
      if (desc_q.size() > 0 && $urandom_range(0, 99) >= desc_gap_percent) begin
        ebuf.desc_valid <= 1'b1;
        ebuf.desc <= desc_q[0].desc;
        ebuf.desc_error <= desc_q[0].error;
        ebuf.desc_run <= desc_q[0].run;
      end else begin
        ebuf.desc_valid <= 1'b0;
        ebuf.desc <= {$urandom(), $urandom(), $urandom(), $urandom()};
        ebuf.desc_error <= 1'b0;
        ebuf.desc_run <= $urandom_range(0, 1);
      end
    end

    // items
    taken = ebuf.item_valid && ebuf.item_ready;
    if (taken && item_q.size() > 0) void'(item_q.pop_front());
    if (!driver_run) begin
      ebuf.item_valid <= 1'b0;
    end else if (!ebuf.item_valid || taken) begin
      if (item_q.size() > 0 && $urandom_range(0, 99) >= item_gap_percent) begin
        ebuf.item_valid <= 1'b1;
        ebuf.item_is_xing <= item_q[0].is_xing;
        ebuf.item_last <= item_q[0].last;
        ebuf.item_data <= item_q[0].data;
        ebuf.item_errored <= item_q[0].errored;
        ebuf.item_link <= item_q[0].link;
        ebuf.item_ring_error <= item_q[0].ring_error;
      end else begin
        ebuf.item_valid <= 1'b0;
        ebuf.item_data  <= $urandom();
      end
    end

    tready <= $urandom_range(0, 99) >= tready_low_percent;
  end

  // stream check
  int errors;
  int passed;
  int failed;
  int got_fragments;
  int got_truncated;
  int got_desc_errors;
  int got_mismatches;
  int got_seu;
  int got_words;
  longint first_beat;
  longint last_beat;
  bit was_reset;

  task automatic error(string what);
    errors++;
    if (errors <= 20) $display("  cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      was_reset <= 1'b1;
    end else begin
      was_reset <= 1'b0;
    end
    if (was_reset && tvalid !== 1'b0) error("tvalid high in reset or in the first cycle after it");
    if (rst_n === 1'b1) begin
      if (tvalid && tready) begin
        if (got_words == 0) first_beat = cycle;
        last_beat = cycle;
        got_words++;
        if (expect_q.size() == 0) begin
          error($sformatf("unexpected word %h", tdata));
        end else begin
          beat_t want;
          want = expect_q.pop_front();
          if (tdata !== want.data || tlast !== want.last || tkind !== want.kind) begin
            error($sformatf("word %h last %b kind %s, model %h last %b kind %s", tdata, tlast,
                            tkind.name(), want.data, want.last, want.kind.name()));
          end
          if (tlast) got_fragments++;
        end
      end
      got_truncated += int'(truncated);
      got_desc_errors += int'(desc_error);
      got_mismatches += int'(evt_mismatch);
      got_seu += int'(seu);
    end
    if (cycle > WatchdogCycles) begin
      $display("watchdog: %0d cycles", cycle);
      $fatal(1, "%0d passed, %0d failed", passed, failed + 1);
    end
  end

  // cases

  function automatic void clear_counts();
    expect_fragments = 0;
    expect_truncated = 0;
    expect_desc_errors = 0;
    expect_mismatches = 0;
    expect_words = 0;
    got_fragments = 0;
    got_truncated = 0;
    got_desc_errors = 0;
    got_mismatches = 0;
    got_seu = 0;
    got_words = 0;
  endfunction

  task automatic drain();
    int waited;
    waited = 0;
    while ((desc_q.size() > 0 || item_q.size() > 0 || expect_q.size() > 0) &&
           waited < DrainCycles) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (waited >= DrainCycles) begin
      error($sformatf(
            "stream stopped with %0d descriptors, %0d items and %0d words left",
            desc_q.size(),
            item_q.size(),
            expect_q.size()
            ));
    end
  endtask

  task automatic finish_case(string what);
    drain();
    if (got_fragments != expect_fragments) begin
      error($sformatf("fragments %0d, model %0d", got_fragments, expect_fragments));
    end
    if (got_truncated != expect_truncated) begin
      error($sformatf("truncated pulses %0d, model %0d", got_truncated, expect_truncated));
    end
    if (got_desc_errors != expect_desc_errors) begin
      error($sformatf("descriptor error pulses %0d, model %0d", got_desc_errors, expect_desc_errors
            ));
    end
    if (got_mismatches != expect_mismatches) begin
      error($sformatf("event mismatch pulses %0d, model %0d", got_mismatches, expect_mismatches));
    end
    if (got_words != expect_words)
      error($sformatf("words %0d, model %0d", got_words, expect_words));
    if (errors == 0) begin
      passed++;
      $display("PASS %s (%0d fragments, %0d words)", what, got_fragments, got_words);
    end else begin
      failed++;
      $display("FAIL %s: %0d errors", what, errors);
    end
    errors = 0;
    clear_counts();
  endtask

  // configuration changes between cases, while the builder is idle
  task automatic configure(int window, int trunc_limit);
    cfg.window <= WindowW'(window);
    cfg.trunc_limit <= StubCountW'(trunc_limit);
    @(posedge clk);
  endtask

  task automatic set_flow(int desc_gap, int item_gap, int tready_low);
    desc_gap_percent   = desc_gap;
    item_gap_percent   = item_gap;
    tready_low_percent = tready_low;
  endtask

  task automatic case_random(int count, int tready_low);
    set_flow(20, 20, tready_low);
    add_random(count);
    finish_case($sformatf("%0d random descriptors, tready low %0d%%", count, tready_low));
  endtask

  task automatic case_truncation(int limit_written, int tready_low);
    int limit;
    configure(int'(cfg.window), limit_written);
    limit = limit_active();
    set_flow(10, 10, tready_low);
    for (int delta = -1; delta <= 1; delta++) begin
      int stubs;
      stubs = limit + delta;
      if (stubs >= 0 && stubs <= WindowMax * NumLinks) begin
        add_window(WindowMax, stubs, 1'b0, 0);
        add_window((stubs + NumLinks - 1) / NumLinks + ((stubs == 0) ? 1 : 0), stubs, 1'b0, 0);
      end
    end
    finish_case($sformatf(
                "truncation limit %0d (acts as %0d), stub counts %0d to %0d",
                limit_written,
                limit,
                limit - 1,
                limit + 1
                ));
  endtask

  // the limit comes from each descriptor, whatever TRUNC_LIMIT says while it is built
  task automatic case_descriptor_limit();
    int limits[6] = '{1, 128, 4, 2, 127, 40};
    set_flow(10, 10, 30);
    driver_run = 0;
    @(posedge clk);
    foreach (limits[index]) begin
      window_limit = limits[index];
      add_window(WindowMax,
                 (limits[index] < WindowMax * NumLinks) ? limits[index] + 1 : limits[index], 1'b0,
                 0);
      add_window(2, limits[index] > 32 ? 32 : limits[index], 1'b0, 0);
    end
    window_limit = -1;
    @(negedge clk);
    driver_run = 1;
    repeat (30) begin
      repeat ($urandom_range(5, 40)) @(posedge clk);
      cfg.trunc_limit <= StubCountW'($urandom_range(0, 255));
    end
    finish_case("truncation limit of each descriptor, TRUNC_LIMIT changed while building");
    configure(int'(cfg.window), 128);
  endtask

  // Ring words that fail to decode turn up errored after the header was sent. The header describes
  // the rows as written, and trailer 0 reports the ring error and the drops actually made.
  task automatic case_ring_errors();
    set_flow(10, 10, 30);
    window_ring_errors = 1;
    window_limit = 2;
    add_window(1, 2, 1'b0, 0);
    add_window(1, 1, 1'b0, 0);
    window_limit = 3;
    add_window(2, 3, 1'b0, 0);
    window_limit = 128;
    add_window(4, -1, 1'b0, 0);
    window_ring_errors = 3;
    repeat (20) begin
      window_limit = $urandom_range(1, 40);
      add_window($urandom_range(1, WindowMax), -1, 1'b0, 0);
    end
    window_ring_errors = 0;
    window_limit = -1;
    finish_case("ring words that fail to decode");
  endtask

  task automatic case_runs();
    set_flow(20, 20, 30);
    add_run(1, 0);
    add_run(2, 0);
    add_window(3, -1, 1'b0, 0);
    add_run(7, 0);
    add_run(3, 1);
    add_run(1, 2);
    add_run(4, 0);
    finish_case("runs of lost events");
  endtask

  task automatic case_desc_errors();
    set_flow(20, 20, 30);
    add_window(2, -1, 1'b0, 0);
    add_desc_error();
    add_window(2, -1, 1'b0, 0);
    add_desc_error();
    add_desc_error();
    add_run(2, 0);
    add_desc_error();
    add_window(1, -1, 1'b0, 1);
    finish_case("descriptor errors");
  endtask

  task automatic case_mismatch();
    set_flow(20, 20, 30);
    add_window(3, -1, 1'b0, 1);
    add_window(3, -1, 1'b0, 0);
    add_window(1, -1, 1'b0, 2);
    add_window(1, -1, 1'b0, 0);
    add_run(2, 1);
    add_window(2, -1, 1'b0, 0);
    // counter wraps at 24 bits
    restart_value = int'(EvtMask) - 1;
    add_window(1, -1, 1'b0, 2);
    restart_value = -1;
    add_run(3, 0);
    add_window(1, -1, 1'b0, 0);
    finish_case("event counter mismatch, restart and wrap");
  endtask

  task automatic case_back_to_back();
    set_flow(0, 0, 0);
    // descriptors are all queued before the first one is taken
    driver_run = 0;
    @(posedge clk);
    for (int index = 0; index < 30; index++) begin
      if (index % 5 == 3) begin
        add_run(2, 0);
      end else if (index % 7 == 5) begin
        add_desc_error();
      end else begin
        add_window($urandom_range(1, WindowMax), -1, 1'b0, 0);
      end
    end
    @(negedge clk);
    driver_run = 1;
    drain();
    if (last_beat - first_beat + 1 != longint'(got_words)) begin
      error($sformatf("%0d words took %0d cycles", got_words, last_beat - first_beat + 1));
    end
    finish_case("back-to-back fragments at one word per cycle");
  endtask

  task automatic case_reset_in_traffic();
    set_flow(10, 10, 20);
    add_random(20);
    repeat (300) @(posedge clk);
    @(negedge clk);
    driver_run = 0;
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    desc_q.delete();
    item_q.delete();
    expect_q.delete();
    clear_counts();
    model_own = 0;
    model_restarts = 0;
    set_flow(0, 10, 20);
    add_window(2, -1, 1'b0, 0);
    add_random(10);
    // the first cycle after the reset presents a descriptor
    driver_run = 1;
    @(posedge clk);
    rst_n <= 1'b1;
    set_flow(10, 10, 20);
    finish_case("core reset in traffic, descriptor in the first cycle after it");
  endtask

  // one copy is forced to a wrong value for part of a cycle, as an upset would
  logic [4:0] upset_control;
  logic [EvtW-1:0] upset_evt;
  logic [1:0] upset_valid;
  logic [2*$bits(return_e)+1:0] upset_framing;
  logic [RestartsW-1:0] upset_restarts;

  task automatic case_upsets();
    set_flow(10, 10, 20);
    add_random(40);
    for (int which = 0; which < 5; which++) begin
      repeat (50) @(posedge clk);
      #1;
      upset_control = ~u_dut.u_control.copy_q[0];
      upset_evt = ~u_dut.u_own_evt.copy_q[1];
      upset_valid = ~u_dut.u_valid.copy_q[2];
      upset_framing = ~u_dut.u_framing.copy_q[1];
      upset_restarts = ~u_dut.u_own_restarts.copy_q[0];
      case (which)
        0: force u_dut.u_control.copy_q[0] = upset_control;
        1: force u_dut.u_own_evt.copy_q[1] = upset_evt;
        2: force u_dut.u_valid.copy_q[2] = upset_valid;
        3: force u_dut.u_framing.copy_q[1] = upset_framing;
        default: force u_dut.u_own_restarts.copy_q[0] = upset_restarts;
      endcase
      #1;
      case (which)
        0: release u_dut.u_control.copy_q[0];
        1: release u_dut.u_own_evt.copy_q[1];
        2: release u_dut.u_valid.copy_q[2];
        3: release u_dut.u_framing.copy_q[1];
        default: release u_dut.u_own_restarts.copy_q[0];
      endcase
    end
    drain();
    if (got_seu != 5) error($sformatf("%0d voter mismatches for 5 upsets", got_seu));
    finish_case("single-copy upsets in traffic");
  endtask

  `include "tb_cfg_reset.svh"

  initial begin
    rst_n = 1'b0;
    tready = 1'b0;
    cycle = 0;
    driver_run = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    model_own = 0;
    model_restarts = 0;
    was_reset = 1'b0;
    set_flow(0, 0, 0);
    clear_counts();
    ebuf.desc_valid = 1'b0;
    ebuf.desc = '0;
    ebuf.desc_error = 1'b0;
    ebuf.desc_run = 1'b0;
    ebuf.item_valid = 1'b0;
    ebuf.item_is_xing = 1'b0;
    ebuf.item_last = 1'b0;
    ebuf.item_data = '0;
    ebuf.item_errored = 1'b0;
    ebuf.item_link = '0;
    ebuf.item_ring_error = 1'b0;
    cfg_reset_values();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    driver_run = 1;

    case_back_to_back();
    case_random(300, 10);
    case_random(300, 50);
    configure(0, 128);
    case_runs();
    configure(12, 128);
    case_desc_errors();
    configure(5, 128);
    case_mismatch();
    case_descriptor_limit();
    case_ring_errors();
    case_truncation(128, 10);
    case_truncation(127, 10);
    case_truncation(64, 50);
    case_truncation(16, 50);
    case_truncation(5, 10);
    case_truncation(1, 10);
    case_truncation(0, 10);
    case_truncation(129, 10);
    case_truncation(200, 50);
    configure(8, 20);
    case_random(200, 50);
    configure(3, 128);
    case_reset_in_traffic();
    case_upsets();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "event builder test failed");
    $finish;
  end

endmodule
