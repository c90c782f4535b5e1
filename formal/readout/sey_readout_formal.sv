module sey_readout_formal
  import sey_pkg::*;
#(
    parameter int Credits = 4,
    parameter int Runs = 2,
    parameter int MaxWindow = 2,
    parameter int CoverMask = -1
) (
    input logic                        clk_i,
    input logic                        l1a_in,
    input logic                        ecr_in,
    input logic                        resync_in,
    input aligned_word_t [        1:0] row_in,
    input logic                        stale_in,
    input logic                        desc_ready_in,
    input logic                        item_ready_in,
    input logic          [WindowW-1:0] window_seed,
    input logic          [        6:0] throttle_high_seed,
    input logic          [        6:0] throttle_low_seed,
    input logic          [        7:0] watch_seed
);

  localparam int Links = 2;
  localparam int RingRows = 256;
  localparam int Track = 32;
  localparam int TrackW = $clog2(Track);
  localparam int CountW = 8;

  typedef logic [CountW-1:0] count_t;

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_row_if latency_row ();
  sey_ring_if ring ();
  sey_ebuf_if ebuf ();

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

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else if (!phase_q) begin
      evt_q <= evt_now + EvtW'(accept);
    end
  end

  assign timing.xing = rst_n && phase_q;
  assign timing.phase = !phase_q;
  assign timing.l1a = accept;
  assign timing.ecr = rst_n && !phase_q && ecr_in;
  assign timing.resync = rst_n && !phase_q && resync_in;
  assign timing.evt = evt_now;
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
      .throttle_o  (throttle),
      .in_use_o    (in_use),
      .ecc_single_o(ecc_single),
      .ecc_double_o(ecc_double),
      .seu_o       (buffer_seu)
  );

  // every accept in order: its event counter, restart mark and crossing
  logic   [CountW-1:0] acc_evt     [Track];
  logic                acc_restart [Track];
  count_t              acc_crossing[Track];
  count_t              accepts_q;
  count_t              covered_q;
  logic                restart_q;
  logic                restart_now;

  assign restart_now = restart_q || reset_command;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      accepts_q <= '0;
      restart_q <= 1'b1;
    end else if (!phase_q) begin
      restart_q <= accept ? 1'b0 : restart_now;
      if (accept) begin
        acc_evt[accepts_q[TrackW-1:0]] <= evt_now[CountW-1:0];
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
        if (!ebuf.desc.is_run) begin
          open_q <= 1'b1;
          first_row_q <= acc_crossing[covered_q[TrackW-1:0]] + count_t'(MatchOffsetK);
          rows_q <= window.rows;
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

  // the accepts stay within what the harness tracks
  always_comb begin
    assume (!rst_n || accepts_q < count_t'(Track - 1));
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      // descriptors in accept order with the event counter of their first accept, none lost or
      // made up
      if (desc_take) begin
        assert (!ebuf.desc_error);
        assert (covered_q < accepts_q);
        assert (length != '0);
        assert ({1'b0, covered_q} + (CountW + 1)'(length) <= {1'b0, accepts_q});
        assert (ebuf.desc.evt == EvtW'(acc_evt[covered_q[TrackW-1:0]]));
        assert (ebuf.desc.evt_restart == acc_restart[covered_q[TrackW-1:0]]);
        assert (ebuf.desc.is_run || window.rows == rows_want);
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
      if (item_take && ebuf.item_is_xing && row_crossing == watch) begin
        assert (valid_bits[1] == (watched_row_q[1].status == StatusValid));
        assert (error_bits[1] == (watched_row_q[1].status == StatusErrored));
        assert (!valid_bits[0] || watched_row_q[0].status == StatusValid);
        assert (valid_bits[0] || error_bits[0] || watched_row_q[0].status == StatusEmpty ||
                watched_row_q[0].status == StatusMasked);
        assert (!(valid_bits[0] && error_bits[0]));
      end
      if (item_take && !ebuf.item_is_xing && watching_q) begin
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

  // reachability of the cases the assertions are about
  localparam int Reaches = 11;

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
  assume property (@(posedge clk_i) disable iff (!rst_n) accepts_q < count_t'(Track - 1));

  // descriptors
  desc_no_error :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_take |-> !ebuf.desc_error);
  desc_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_take |-> covered_q < accepts_q);
  desc_length :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_take |-> length != '0);
  desc_within_accepts :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_take |-> {1'b0, covered_q} + (CountW + 1)'(length) <= {1'b0, accepts_q});
  desc_evt :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_take |-> ebuf.desc.evt == EvtW'(acc_evt[covered_q[TrackW-1:0]]));
  desc_restart :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_take |-> ebuf.desc.evt_restart == acc_restart[covered_q[TrackW-1:0]]);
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

  for (genvar index = 0; index < Reaches; index++) begin : gen_reach
    if (CoverMask[index]) begin : gen_cover
      cover property (@(posedge clk_i) disable iff (!rst_n) reach[index]);
    end
  end
`endif

endmodule
