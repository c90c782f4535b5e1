module sey_readout_formal
  import sey_pkg::*;
#(
    parameter int Credits = 4,
    parameter int Runs = 2,
    parameter int MaxWindow = 2,
    parameter int Track = 32,
    parameter bit FollowData = 1'b1,
    parameter bit CheckOrder = 1'b1,
    parameter bit Upsets = 1'b1,
    parameter bit Steer = 1'b0,
    parameter int CoverMask = -1
) (
    input logic                               clk_i,
    input logic                               l1a_in,
    input logic                               ecr_in,
    input logic                               resync_in,
    input aligned_word_t [               1:0] row_in,
    input logic                               stale_in,
    input logic                               desc_ready_in,
    input logic                               item_ready_in,
    input logic          [       WindowW-1:0] window_seed,
    input logic          [               6:0] throttle_high_seed,
    input logic          [               6:0] throttle_low_seed,
    input logic          [               7:0] watch_seed,
    input logic          [ReturnCreditsW-1:0] credits_back_in,
    input logic          [   ReturnRunsW-1:0] runs_back_in
);

  localparam int Links = 2;
  localparam int RingRows = 256;
  localparam int TrackW = $clog2(Track);
  localparam int CountW = 8;

  typedef logic [CountW-1:0] count_t;

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_row_if latency_row ();
  sey_ring_if ring ();
  sey_ebuf_if ebuf ();
  sey_return_if ret ();

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  // free inputs, with the configuration and the watched crossing taken in reset
  logic   [WindowW-1:0] window_in;
  logic   [        6:0] throttle_high_in;
  logic   [        6:0] throttle_low_in;
  count_t               watch;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      window_in <= window_seed;
      throttle_high_in <= throttle_high_seed;
      throttle_low_in <= throttle_low_seed;
      watch <= watch_seed;
    end
  end

  // crossings of two cycles, commands and rows in the second
  logic phase_q;
  count_t crossing_q;
  logic [EvtW-1:0] evt_q;
  logic [EvtW-1:0] evt_now;
  logic [RestartsW-1:0] restarts_q;
  logic [RestartsW-1:0] restarts_now;
  logic reset_command;
  logic accept;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      phase_q <= 1'b1;
      crossing_q <= '1;
    end else begin
      phase_q <= !phase_q;
      if (phase_q) crossing_q <= crossing_q + 1'b1;
    end
  end

  assign reset_command = rst_n && !phase_q && (ecr_in || resync_in);
  assign accept = rst_n && !phase_q && l1a_in;
  assign evt_now = reset_command ? '0 : evt_q;
  assign restarts_now = restarts_q + RestartsW'(reset_command);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      evt_q <= '0;
      restarts_q <= '0;
    end else if (!phase_q) begin
      evt_q <= evt_now + EvtW'(accept);
      restarts_q <= restarts_now;
    end
  end

  assign timing.xing = rst_n && phase_q;
  assign timing.phase = !phase_q;
  assign timing.l1a = accept;
  assign timing.ecr = rst_n && !phase_q && ecr_in;
  assign timing.resync = rst_n && !phase_q && resync_in;
  assign timing.evt = evt_now;
  assign timing.restarts = restarts_now;
  assign timing.bx = BxW'(crossing_q);
  assign timing.bc0 = 1'b0;
  assign timing.bcr = 1'b0;
  assign timing.test_pulse = 1'b0;
  assign timing.rephase = 1'b0;
  assign timing.apply_shadow = 1'b0;

  always_comb begin
    latency_row.row = '0;
    latency_row.row[Links-1:0] = row_in;
  end
  assign latency_row.stale = stale_in;
  assign latency_row.strobe = rst_n && !phase_q;

  assign cfg.window = window_in;
  assign cfg.throttle_high = throttle_high_in;
  assign cfg.throttle_low = throttle_low_in;
  assign ebuf.desc_ready = desc_ready_in;
  assign ebuf.item_ready = item_ready_in;

  logic accept_pulse;
  logic lost_pulse;
  logic matcher_seu;
  logic buffer_seu;
  logic throttle;
  logic [6:0] in_use;
  logic [1:0] ecc_single;
  logic [1:0] ecc_double;

  sey_trigger_matcher #(
      .Links    (Links),
      .MaxWindow(MaxWindow),
      .Runs     (Runs),
      .RingRows (RingRows)
  ) u_matcher (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .timing  (timing),
      .cfg     (cfg),
      .row     (latency_row),
      .ring    (ring),
      .accept_o(accept_pulse),
      .lost_o  (lost_pulse),
      .seu_o   (matcher_seu)
  );

  sey_event_buffer #(
      .Links   (Links),
      .Credits (Credits),
      .Runs    (Runs),
      .RingRows(RingRows)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cfg         (cfg),
      .ring        (ring),
      .ebuf        (ebuf),
      .ret         (ret),
      .throttle_o  (throttle),
      .in_use_o    (in_use),
      .ecc_single_o(ecc_single),
      .ecc_double_o(ecc_double),
      .seu_o       (buffer_seu)
  );

  // every accept in order: its event counter, restart mark and crossing
  logic   [     EvtW-1:0] acc_evt     [Track];
  logic   [RestartsW-1:0] acc_restarts[Track];
  logic                   acc_restart [Track];
  count_t                 acc_crossing[Track];
  count_t                 accepts_q;
  count_t                 covered_q;
  logic                   restart_q;
  logic                   restart_now;

  assign restart_now = restart_q || reset_command;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      accepts_q <= '0;
      restart_q <= 1'b1;
    end else if (!phase_q) begin
      restart_q <= accept ? 1'b0 : restart_now;
      if (accept) begin
        acc_evt[accepts_q[TrackW-1:0]] <= evt_now;
        acc_restarts[accepts_q[TrackW-1:0]] <= restarts_now;
        acc_restart[accepts_q[TrackW-1:0]] <= restart_now;
        acc_crossing[accepts_q[TrackW-1:0]] <= crossing_q;
        accepts_q <= accepts_q + 1'b1;
      end
    end
  end

  // the row under watch, as it left the latency buffer
  aligned_word_t [Links-1:0] watched_row_q;

  always_ff @(posedge clk_i) begin
    if (rst_n && !phase_q && crossing_q == watch) begin
      watched_row_q <= row_in;
    end
  end

  // the builder side
  logic                         desc_take;
  logic                         item_take;
  window_desc_t                 window;
  logic         [RunCountW-1:0] length;
  logic         [  WindowW-1:0] rows_want;
  logic                         open_q;
  count_t                       first_row_q;
  logic         [  WindowW-1:0] rows_q;
  logic         [  WindowW-1:0] row_index_q;
  logic                         watching_q;
  logic         [    Links-1:0] pending_q;
  count_t                       row_crossing;
  logic         [ NumLinks-1:0] valid_bits;
  logic         [ NumLinks-1:0] error_bits;
  logic         [    Links-1:0] lowest;

  assign desc_take = rst_n && ebuf.desc_valid && ebuf.desc_ready;
  assign item_take = rst_n && ebuf.item_valid && ebuf.item_ready;
  assign window = window_desc_t'(ebuf.desc.body);
  assign length = ebuf.desc.is_run ? ebuf.desc.body[RunCountW-1:0] : RunCountW'(1);
  assign rows_want = (window_in == '0) ? WindowW'(1) :
      (window_in > WindowW'(MaxWindow)) ? WindowW'(MaxWindow) : window_in;
  assign row_crossing = first_row_q + count_t'(row_index_q);
  assign valid_bits = ebuf.item_data[StreamW-1-:NumLinks];
  assign error_bits = ebuf.item_data[NumLinks-1:0];
  assign lowest = pending_q & ~(pending_q - 1'b1);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      covered_q <= '0;
      open_q <= 1'b0;
      watching_q <= 1'b0;
      pending_q <= '0;
    end else begin
      if (desc_take) begin
        covered_q <= covered_q + count_t'(length);
        if (!ebuf.desc.is_run && !ebuf.desc_error) begin
          open_q <= 1'b1;
          first_row_q <= acc_crossing[covered_q[TrackW-1:0]] + count_t'(MatchOffsetK);
          rows_q <= (window.rows == '0) ? WindowW'(1) : window.rows;
          row_index_q <= '0;
        end
      end
      if (item_take) begin
        if (ebuf.item_is_xing) begin
          row_index_q <= row_index_q + 1'b1;
          watching_q  <= row_crossing == watch;
          pending_q   <= valid_bits[Links-1:0] | error_bits[Links-1:0];
        end else begin
          pending_q <= pending_q & ~lowest;
        end
        if (ebuf.item_last) open_q <= 1'b0;
      end
    end
  end

  // The outputs give a credit or run entry back in any cycle after the builder has read its
  // fragment, several at once. A decoded run of no events is returned by the buffer at the take.
  logic            credit_done;
  logic            run_done;
  logic            run_empty;
  run_desc_t       taken_run;
  count_t          credit_back;
  logic      [2:0] run_back;
  count_t          done_credits_q;
  logic      [2:0] done_runs_q;

  assign credit_done = (open_q && item_take && ebuf.item_last) ||
      (desc_take && !ebuf.desc.is_run && ebuf.desc_error);
  assign taken_run = run_desc_t'(ebuf.desc.body[RunDescW-1:0]);
  assign run_empty = desc_take && ebuf.desc.is_run && !ebuf.desc_error && taken_run.count == '0;
  assign run_done = desc_take && ebuf.desc.is_run && !run_empty;
  assign credit_back = count_t'(credits_back_in) <= done_credits_q ? count_t'(credits_back_in) :
      done_credits_q;
  assign run_back = 3'(runs_back_in) <= done_runs_q ? 3'(runs_back_in) : done_runs_q;
  assign ret.credits = ReturnCreditsW'(credit_back);
  assign ret.runs = ReturnRunsW'(run_back);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      done_credits_q <= '0;
      done_runs_q <= '0;
    end else begin
      done_credits_q <= done_credits_q + count_t'(credit_done) - credit_back;
      done_runs_q <= done_runs_q + 3'(run_done) - run_back;
    end
  end

  // A reset that a run continues through marks the first descriptor after the run, so the mark
  // expected of a descriptor also takes in the accepts of the run before it.
  logic         [    Track-1:0] written_marks;
  logic         [    Track-1:0] covered_marks;
  logic                         written_carry_q;
  logic                         covered_carry_q;
  logic                         written_carry;
  logic                         covered_carry;
  logic                         written_mark;
  logic                         covered_mark;

  // the matcher side: descriptors as written into the buffer
  logic                         desc_write;
  window_desc_t                 written_window;
  run_desc_t                    written_run;
  logic         [RunCountW-1:0] written_length;
  logic         [  WindowW-1:0] written_rows;
  count_t                       written_q;

  assign desc_write = rst_n && ring.desc_we;
  assign written_window = window_desc_t'(ring.desc.body);
  assign written_run = run_desc_t'(ring.desc.body[RunDescW-1:0]);
  assign written_length = ring.desc.is_run ? written_run.count : RunCountW'(1);
  assign written_rows = ring.desc.is_run ? written_run.rows : written_window.rows;

  always_comb begin
    for (int index = 0; index < Track; index++) begin
      written_marks[index] = acc_restart[index] &&
          TrackW'(index) - written_q[TrackW-1:0] != '0 &&
          RunCountW'(TrackW'(TrackW'(index) - written_q[TrackW-1:0])) < written_length;
      covered_marks[index] = acc_restart[index] &&
          TrackW'(index) - covered_q[TrackW-1:0] != '0 &&
          RunCountW'(TrackW'(TrackW'(index) - covered_q[TrackW-1:0])) < length;
    end
  end

  assign written_carry = |written_marks;
  assign covered_carry = |covered_marks;
  assign written_mark  = acc_restart[written_q[TrackW-1:0]] || written_carry_q;
  assign covered_mark  = acc_restart[covered_q[TrackW-1:0]] || covered_carry_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      written_q <= '0;
      written_carry_q <= 1'b0;
      covered_carry_q <= 1'b0;
    end else begin
      if (desc_write) begin
        written_q <= written_q + count_t'(written_length);
        written_carry_q <= written_carry;
      end
      if (desc_take) begin
        covered_carry_q <= covered_carry;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && desc_write && CheckOrder) begin
      assert (accepts_q != written_q);
      assert (written_length != '0);
      assert (written_length <= RunCountW'(count_t'(accepts_q - written_q)));
      assert (ring.desc.evt == acc_evt[written_q[TrackW-1:0]]);
      assert (ring.desc.restarts == acc_restarts[written_q[TrackW-1:0]]);
      assert (ring.desc.evt_restart == written_mark);
      assert (written_rows == rows_want);
    end
  end

  // Deep runs can leave out the memory upsets, which the shallow runs cover. Every read then
  // returns what was written. Simulation draws its own upsets.
`ifndef VERILATOR
  if (!Upsets) begin : gen_no_upsets
    for (genvar tile = 0; tile < 2; tile++) begin : gen_tile
      always_comb begin
        assume (!u_buffer.u_ring.u_ram.gen_tile[tile].gen_macro.u_macro.flip_a);
        assume (!u_buffer.u_ring.u_ram.gen_tile[tile].gen_macro.u_macro.flip_b);
        assume (!u_buffer.u_desc_queue.gen_copy[0].u_ram.gen_tile[tile].gen_macro.u_macro.flip);
        assume (!u_buffer.u_desc_queue.gen_copy[1].u_ram.gen_tile[tile].gen_macro.u_macro.flip);
      end
    end
  end
`endif

  // Steered runs keep the builder ready, the windows one row long and empty, and the commands and
  // stale rows away. That shortens the search for the deep cases of windows and credits.
  if (Steer) begin : gen_steer
    always_comb begin
      assume (desc_ready_in && item_ready_in && !stale_in && !ecr_in && !resync_in);
      assume (row_in[0].status == StatusEmpty && row_in[1].status == StatusEmpty);
      assume (window_seed == WindowW'(1));
    end
  end

  // The accepts not yet covered by a descriptor stay within what the harness tracks. Every count
  // is kept modulo its width, so the number of accepts is not limited.
  always_comb begin
    assume (!rst_n || count_t'(accepts_q - (FollowData ? covered_q : written_q)) <
        count_t'(Track - 1));
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      // descriptors in accept order with the event counter of their first accept, none lost or
      // made up
      if (desc_take && FollowData) begin
        assert (!ebuf.desc_error);
        assert (accepts_q != covered_q);
        assert (length != '0);
        assert (length <= RunCountW'(count_t'(accepts_q - covered_q)));
        assert (ebuf.desc.evt == acc_evt[covered_q[TrackW-1:0]]);
        assert (ebuf.desc.restarts == acc_restarts[covered_q[TrackW-1:0]]);
        assert (ebuf.desc.evt_restart == covered_mark);
        assert (ebuf.desc.is_run || window.rows == rows_want);
      end
      if (desc_take) begin
        assert (!open_q);
      end

      // each row of a window exactly once, in crossing order
      if (item_take) begin
        assert (open_q);
        if (ebuf.item_is_xing) begin
          assert (row_index_q < rows_q);
          assert (pending_q == '0);
          assert (valid_bits[NumLinks-1:Links] == '0 && error_bits[NumLinks-1:Links] == '0);
        end else begin
          assert (pending_q != '0);
        end
        assert (ebuf.item_last == (ebuf.item_is_xing ?
            (row_index_q + 1'b1 == rows_q && (valid_bits[Links-1:0] | error_bits[Links-1:0]) == '0) :
            (row_index_q == rows_q && pending_q == lowest)));
      end

      // the second link is delivered exactly as it entered, whatever happens to the first link
      if (FollowData && item_take && ebuf.item_is_xing && row_crossing == watch) begin
        assert (valid_bits[1] == (watched_row_q[1].status == StatusValid));
        assert (error_bits[1] == (watched_row_q[1].status == StatusErrored));
        assert (!valid_bits[0] || watched_row_q[0].status == StatusValid);
        assert (valid_bits[0] || error_bits[0] || watched_row_q[0].status == StatusEmpty ||
                watched_row_q[0].status == StatusMasked);
        assert (!(valid_bits[0] && error_bits[0]));
      end
      if (FollowData && item_take && !ebuf.item_is_xing && watching_q) begin
        assert (Links'(1) << ebuf.item_link == lowest);
        if (ebuf.item_link == LinkIdxW'(1)) begin
          assert (ebuf.item_data == watched_row_q[1].stub);
          assert (ebuf.item_errored == (watched_row_q[1].status == StatusErrored));
        end
        if (ebuf.item_link == LinkIdxW'(0) && !ebuf.item_errored) begin
          assert (ebuf.item_data == watched_row_q[0].stub);
        end
      end
    end
  end

  // Auxiliary invariants for induction. They tie the builder-side record of the open window to the
  // read pipeline of the ring: rows still to come, stubs still owed and the one last mark.
  typedef logic [WindowW+1:0] rows_t;

  logic              ring_busy;
  logic              rows_done;
  logic              fetch;
  logic              held;
  logic              row;
  logic              row_xing;
  logic  [Links-1:0] row_pending;
  logic  [Links-1:0] row_bits;
  logic              head;
  logic              spare;
  logic              head_xing;
  logic              spare_xing;
  logic              head_last;
  logic              spare_last;
  logic              row_last;
  logic  [Links-1:0] head_bits;
  logic  [Links-1:0] spare_bits;
  logic  [Links-1:0] head_link;
  logic  [Links-1:0] spare_link;
  logic  [Links-1:0] owed_head;
  logic  [Links-1:0] owed_spare;
  rows_t             rows_after_spare;
  rows_t             rows_after_head;

  assign ring_busy = u_buffer.u_ring.read_q.busy;
  assign rows_done = u_buffer.u_ring.read_q.rows_left == '0;
  // a row read ahead while the ring is idle belongs to no window yet
  assign fetch = ring_busy && u_buffer.u_ring.read_q.fetch_valid;
  assign held = u_buffer.u_ring.read_q.held_valid;
  assign row = u_buffer.u_ring.read_q.row_valid;
  assign row_xing = row && u_buffer.u_ring.read_q.xing_pending;
  assign row_pending = u_buffer.u_ring.read_q.pending;
  assign row_bits = u_buffer.u_ring.row_valid_bits_q | u_buffer.u_ring.row_error_bits_q;
  assign row_last = row && u_buffer.u_ring.read_q.row_last;
  assign head = u_buffer.u_ring.skid_q.head_valid;
  assign spare = u_buffer.u_ring.skid_q.spare_valid;
  assign head_xing = head && u_buffer.u_ring.head_q.is_xing;
  assign spare_xing = spare && u_buffer.u_ring.spare_q.is_xing;
  assign head_last = head && u_buffer.u_ring.head_q.last;
  assign spare_last = spare && u_buffer.u_ring.spare_q.last;
  assign head_bits = u_buffer.u_ring.head_data_q.data[StreamW-NumLinks+:Links] |
      u_buffer.u_ring.head_data_q.data[Links-1:0];
  assign spare_bits = u_buffer.u_ring.spare_data_q.data[StreamW-NumLinks+:Links] |
      u_buffer.u_ring.spare_data_q.data[Links-1:0];
  assign head_link = Links'(1) << u_buffer.u_ring.head_data_q.link;
  assign spare_link = Links'(1) << u_buffer.u_ring.spare_data_q.link;

  // stubs owed after the head and after the spare entry, and rows still to come behind them
  assign owed_head = !head ? pending_q : head_xing ? head_bits : pending_q & ~head_link;
  assign owed_spare = !spare ? owed_head : spare_xing ? spare_bits : owed_head & ~spare_link;
  assign rows_after_spare = rows_t'(u_buffer.u_ring.read_q.rows_left) + rows_t'(fetch) +
      rows_t'(held) + rows_t'(row_xing);
  assign rows_after_head = rows_after_spare + rows_t'(spare_xing);

  localparam int RingInvariants = 19;

  logic [RingInvariants-1:0] ring_invariant;

  // pipeline shape
  assign ring_invariant[0] = open_q == ring_busy;
  assign ring_invariant[1] = !spare || head;
  assign ring_invariant[2] = ring_busy || (!head && !held && !row && rows_done && pending_q == '0);
  assign ring_invariant[3] = !held || u_buffer.u_ring.read_q.held_last == (!fetch && rows_done);
  assign ring_invariant[4] = !row || row_last == (!fetch && !held && rows_done);
  assign ring_invariant[5] = !row_xing || row_pending == row_bits;
  assign ring_invariant[6] = !row || row_xing || row_pending != '0;

  // rows of the open window
  assign ring_invariant[7] = !open_q || rows_q != '0;
  assign ring_invariant[8] = !open_q ||
      rows_t'(row_index_q) + rows_after_head + rows_t'(head_xing) == rows_t'(rows_q);

  // crossing words carry only the links in use
  assign ring_invariant[9] = !head_xing ||
      (u_buffer.u_ring.head_data_q.data[StreamW-1-:NumLinks-Links] == '0 &&
       u_buffer.u_ring.head_data_q.data[NumLinks-1:Links] == '0);
  assign ring_invariant[10] = !spare_xing ||
      (u_buffer.u_ring.spare_data_q.data[StreamW-1-:NumLinks-Links] == '0 &&
       u_buffer.u_ring.spare_data_q.data[NumLinks-1:Links] == '0);

  // stubs owed, lowest link first, each once
  assign ring_invariant[11] = !head || head_xing ||
      (pending_q != '0 && head_link == (pending_q & ~(pending_q - 1'b1)));
  assign ring_invariant[12] = !head_xing || pending_q == '0;
  assign ring_invariant[13] = !spare || spare_xing ||
      (owed_head != '0 && spare_link == (owed_head & ~(owed_head - 1'b1)));
  assign ring_invariant[14] = !spare_xing || owed_head == '0;
  assign ring_invariant[15] = (!row || row_xing) ? owed_spare == '0 : owed_spare == row_pending;

  // the last mark
  assign ring_invariant[16] = !head || head_last == (rows_after_head == '0 && owed_head == '0);
  assign ring_invariant[17] = !spare || spare_last == (rows_after_spare == '0 && owed_spare == '0);
  assign ring_invariant[18] = !fetch || u_buffer.u_ring.read_q.fetch_last == rows_done;

  always @(posedge clk_i) begin
    if (rst_n) begin
      for (int index = 0; index < RingInvariants; index++) begin
        assert (ring_invariant[index]);
      end
    end
  end

  // reachability of the cases the assertions are about
  localparam int Reaches = 12;

  logic [Reaches-1:0] reach;
  logic               full_seen_q;
  logic               queued;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      full_seen_q <= 1'b0;
    end else if (ring.credits_free == '0) begin
      full_seen_q <= 1'b1;
    end
  end

  assign queued = covered_q != accepts_q;

  assign reach[0] = desc_take && ebuf.desc.is_run;
  assign reach[1] = desc_take && !ebuf.desc.is_run && window.rows == WindowW'(MaxWindow);
  assign reach[2] = item_take && !ebuf.item_is_xing && watching_q && ebuf.item_link == LinkIdxW'(1);
  assign reach[3] = item_take && ebuf.item_is_xing && row_crossing == watch && error_bits[0] &&
      watched_row_q[0].status == StatusValid;
  assign reach[4] = ring.credit_take && ring.credits_free == 7'd1;
  assign reach[5] = desc_take && ebuf.desc.evt_restart && covered_q != '0;
  // every credit held by a window whose descriptor is still to come
  assign reach[6] = ring.credits_free == '0 && accepts_q - covered_q >= count_t'(Credits);
  assign reach[7] = desc_take && ebuf.desc.is_run && length > RunCountW'(1);
  assign reach[8] = timing.ecr && queued;
  assign reach[9] = timing.resync && queued;
  // every credit taken at once, then every window drained
  assign reach[10] = full_seen_q && ring.credits_free == 7'(Credits) && !queued && !open_q;
  // a run of lost events written into the buffer
  assign reach[11] = desc_write && ring.desc.is_run && written_run.count > RunCountW'(1);

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (CoverMask[0]) cover (reach[0]);
      if (CoverMask[1]) cover (reach[1]);
      if (CoverMask[2]) cover (reach[2]);
      if (CoverMask[3]) cover (reach[3]);
      if (CoverMask[4]) cover (reach[4]);
      if (CoverMask[5]) cover (reach[5]);
      if (CoverMask[6]) cover (reach[6]);
      if (CoverMask[7]) cover (reach[7]);
      if (CoverMask[8]) cover (reach[8]);
      if (CoverMask[9]) cover (reach[9]);
      if (CoverMask[10]) cover (reach[10]);
      if (CoverMask[11]) cover (reach[11]);
    end
  end

`ifdef VERILATOR
  // the same properties as concurrent assertions, for simulation
  logic [Links-1:0] link_bits;
  logic             last_expected;
  logic             watched_xing;
  logic             watched_stub;

  assign link_bits = valid_bits[Links-1:0] | error_bits[Links-1:0];
  assign last_expected = ebuf.item_is_xing ? (row_index_q + 1'b1 == rows_q && link_bits == '0) :
      (row_index_q == rows_q && pending_q == lowest);
  assign watched_xing = item_take && ebuf.item_is_xing && row_crossing == watch;
  assign watched_stub = item_take && !ebuf.item_is_xing && watching_q;

  tracked_accepts :
  assume property (@(posedge clk_i) disable iff (!rst_n)
      count_t'(accepts_q - (FollowData ? covered_q : written_q)) < count_t'(Track - 1));

  // descriptors as written
  written_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_write |-> accepts_q != written_q);
  written_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_write |-> written_length != '0);
  written_within_accepts :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_write |-> written_length <= RunCountW'(count_t'(accepts_q - written_q)));
  written_evt :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_write |-> ring.desc.evt == acc_evt[written_q[TrackW-1:0]]);
  written_restarts :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_write |-> ring.desc.restarts == acc_restarts[written_q[TrackW-1:0]]);
  written_restart :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_write |-> ring.desc.evt_restart == written_mark);
  written_rows_match :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_write |-> written_rows == rows_want);

  // descriptors
  desc_no_error :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_take |-> !ebuf.desc_error);
  desc_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_take |-> accepts_q != covered_q);
  desc_length :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_take |-> length != '0);
  desc_within_accepts :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_take |-> length <= RunCountW'(count_t'(accepts_q - covered_q)));
  desc_evt :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_take |-> ebuf.desc.evt == acc_evt[covered_q[TrackW-1:0]]);
  desc_restarts :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_take |-> ebuf.desc.restarts == acc_restarts[covered_q[TrackW-1:0]]);
  desc_restart :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_take |-> ebuf.desc.evt_restart == covered_mark);
  desc_rows :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_take |-> ebuf.desc.is_run || window.rows == rows_want);
  desc_after_window :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_take |-> !open_q);

  // items
  item_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_n) item_take |-> open_q);
  xing_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      item_take && ebuf.item_is_xing |-> row_index_q < rows_q);
  xing_after_stubs :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      item_take && ebuf.item_is_xing |-> pending_q == '0);
  xing_links :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      item_take && ebuf.item_is_xing |->
      valid_bits[NumLinks-1:Links] == '0 && error_bits[NumLinks-1:Links] == '0);
  stub_announced :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      item_take && !ebuf.item_is_xing |-> pending_q != '0);
  item_last :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      item_take |-> ebuf.item_last == last_expected);

  // the watched row
  watch_valid_1 :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_xing |-> valid_bits[1] == (watched_row_q[1].status == StatusValid));
  watch_error_1 :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_xing |-> error_bits[1] == (watched_row_q[1].status == StatusErrored));
  watch_valid_0 :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_xing |-> !valid_bits[0] || watched_row_q[0].status == StatusValid);
  watch_absent_0 :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_xing |-> valid_bits[0] || error_bits[0] || watched_row_q[0].status == StatusEmpty ||
      watched_row_q[0].status == StatusMasked);
  watch_exclusive_0 :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_xing |-> !(valid_bits[0] && error_bits[0]));
  watch_stub_link :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_stub |-> Links'(1) << ebuf.item_link == lowest);
  watch_stub_data_1 :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_stub && ebuf.item_link == LinkIdxW'(1) |-> ebuf.item_data == watched_row_q[1].stub);
  watch_stub_error_1 :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_stub && ebuf.item_link == LinkIdxW'(1) |->
      ebuf.item_errored == (watched_row_q[1].status == StatusErrored));
  watch_stub_data_0 :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      watched_stub && ebuf.item_link == LinkIdxW'(0) && !ebuf.item_errored |->
      ebuf.item_data == watched_row_q[0].stub);

  for (genvar index = 0; index < RingInvariants; index++) begin : gen_ring_invariant
    ring_state :
    assert property (@(posedge clk_i) disable iff (!rst_n) ring_invariant[index]);
  end

  for (genvar index = 0; index < Reaches; index++) begin : gen_reach
    if (CoverMask[index]) begin : gen_cover
      cover property (@(posedge clk_i) disable iff (!rst_n) reach[index]);
    end
  end
`endif

endmodule
