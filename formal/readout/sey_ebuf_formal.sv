module sey_ebuf_formal
  import sey_pkg::*;
#(
    parameter int Credits = 2,
    parameter int Runs = 1,
    parameter int MaxWindow = 2
) (
    input logic                    clk_i,
    input logic                    row_write_in,
    input status_e [          1:0] status_in,
    input logic                    credit_in,
    input logic                    desc_write_in,
    input logic                    desc_run_in,
    input logic    [  WindowW-1:0] rows_in,
    input logic    [RingAddrW-1:0] start_in,
    input logic                    desc_ready_in,
    input logic                    item_ready_in,
    input logic    [          6:0] throttle_high_seed,
    input logic    [          6:0] throttle_low_seed
);

  localparam int Links = 2;
  localparam int RingRows = 256;
  localparam int CountW = 7;
  localparam int Track = 8;
  localparam int TrackW = $clog2(Track);

  // A window's last item is taken within DrainLead + rows * (Links + 1) cycles in which the
  // builder is ready, counted from its descriptor, and a waiting descriptor is offered within
  // OfferBound cycles once no window is open.
  localparam int DrainLead = 3;
  localparam int OfferBound = 3;

  typedef logic [CountW-1:0] count_t;

  sey_cfg_if cfg ();
  sey_ring_if ring ();
  sey_ebuf_if ebuf ();

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  logic [6:0] throttle_high_in;
  logic [6:0] throttle_low_in;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      throttle_high_in <= throttle_high_seed;
      throttle_low_in  <= throttle_low_seed;
    end
  end

  assign cfg.throttle_high = throttle_high_in;
  assign cfg.throttle_low  = throttle_low_in;

  // Only the fields that steer the buffer are free, because the data path is proved in the readout
  // harness and free data would only slow this one down.
  // The matcher side keeps to the matcher's rules: rows in the crossing cycle, descriptors and
  // credit takes in the other cycle, a window descriptor only for a credit already taken, a run
  // descriptor only with a free run entry.
  logic                         phase_q;
  logic         [RingAddrW-1:0] row_address_q;
  count_t                       owed_q;
  logic                         row_write;
  logic                         credit_take;
  logic                         window_write;
  logic                         run_write;
  logic                         desc_write;
  desc_t                        desc;
  window_desc_t                 window;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      phase_q <= 1'b1;
      row_address_q <= '0;
      owed_q <= '0;
    end else begin
      phase_q <= !phase_q;
      if (row_write) row_address_q <= row_address_q + 1'b1;
      owed_q <= owed_q + count_t'(credit_take) - count_t'(window_write);
    end
  end

  assign row_write = rst_n && phase_q && row_write_in;
  assign credit_take = rst_n && !phase_q && credit_in && ring.credits_free != '0;
  assign window_write = rst_n && !phase_q && desc_write_in && !desc_run_in && owed_q != '0;
  assign run_write = rst_n && !phase_q && desc_write_in && desc_run_in && ring.runs_free != '0;
  assign desc_write = window_write || run_write;

  always_comb begin
    window = '0;
    window.start = start_in;
    window.rows = rows_in;
    desc = '0;
    desc.is_run = desc_run_in;
    desc.body = desc_run_in ? WindowDescW'(1) : window;
  end

  always_comb begin
    ring.row = '0;
    for (int link = 0; link < Links; link++) begin
      ring.row[link].status = status_in[link];
    end
  end
  assign ring.row_we = row_write;
  assign ring.row_addr = row_address_q;
  assign ring.desc_we = desc_write;
  assign ring.desc = desc;
  assign ring.credit_take = credit_take;
  assign ring.run_take = run_write;

  assign ebuf.desc_ready = desc_ready_in;
  assign ebuf.item_ready = item_ready_in;

  logic       throttle;
  logic [6:0] in_use;
  logic [1:0] ecc_single;
  logic [1:0] ecc_double;
  logic       buffer_seu;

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

  // descriptors in write order
  logic                      written_run   [Track];
  logic         [TrackW-1:0] write_index_q;
  logic         [TrackW-1:0] read_index_q;
  count_t                    queued_q;

  // the builder side
  logic                      desc_take;
  logic                      item_take;
  logic                      window_begin;
  logic                      window_end;
  logic                      credit_back;
  logic                      open_q;
  window_desc_t              taken_window;
  count_t                    rows_q;
  count_t                    held_q;
  logic         [       2:0] runs_held_q;
  count_t                    drain_wait_q;
  count_t                    drain_bound;
  count_t                    offer_wait_q;

  assign desc_take = rst_n && ebuf.desc_valid && ebuf.desc_ready;
  assign item_take = rst_n && ebuf.item_valid && ebuf.item_ready;
  assign window_begin = desc_take && !ebuf.desc.is_run && !ebuf.desc_error;
  assign window_end = item_take && ebuf.item_last;
  assign taken_window = window_desc_t'(ebuf.desc.body);
  assign credit_back = (open_q && window_end) ||
      (desc_take && !ebuf.desc.is_run && ebuf.desc_error);
  assign drain_bound = count_t'(DrainLead) + count_t'(rows_q) * count_t'(Links + 1);

  always_ff @(posedge clk_i) begin
    if (desc_write) begin
      written_run[write_index_q] <= desc.is_run;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      write_index_q <= '0;
      read_index_q <= '0;
      queued_q <= '0;
      open_q <= 1'b0;
      held_q <= '0;
      runs_held_q <= '0;
      drain_wait_q <= '0;
      offer_wait_q <= '0;
    end else begin
      if (desc_write) write_index_q <= write_index_q + 1'b1;
      if (desc_take) read_index_q <= read_index_q + 1'b1;
      queued_q <= queued_q + count_t'(desc_write) - count_t'(desc_take);
      held_q <= held_q + count_t'(credit_take) - count_t'(credit_back);
      runs_held_q <= runs_held_q + 3'(run_write) - 3'(desc_take && ebuf.desc.is_run);

      if (window_begin) begin
        open_q <= 1'b1;
        rows_q <= count_t'(taken_window.rows);
        drain_wait_q <= '0;
      end else if (window_end) begin
        open_q <= 1'b0;
      end else if (open_q && item_ready_in) begin
        drain_wait_q <= drain_wait_q + 1'b1;
      end

      if (queued_q != '0 && !open_q && !ebuf.desc_valid) begin
        offer_wait_q <= offer_wait_q + 1'b1;
      end else begin
        offer_wait_q <= '0;
      end
    end
  end

  // the matcher writes windows of one to MaxWindow rows
  always_comb begin
    assume (!window_write || (rows_in != '0 && rows_in <= WindowW'(MaxWindow)));
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      // every credit and run entry owned once, returned with the last item of its window or with
      // its run descriptor
      assert (ring.credits_free == count_t'(Credits) - held_q);
      assert (ring.runs_free == 3'(Runs) - runs_held_q);

      // descriptors in write order, none made up, and never during a window
      if (ebuf.desc_valid) begin
        assert (queued_q != '0);
        assert (!open_q);
      end
      if (desc_take) begin
        assert (ebuf.desc.is_run == written_run[read_index_q]);
      end

      // items only inside a window
      if (ebuf.item_valid) begin
        assert (open_q);
      end

      // progress within a bound
      if (open_q) begin
        assert (drain_wait_q <= drain_bound);
      end
      assert (offer_wait_q <= count_t'(OfferBound));
    end
  end

`ifdef VERILATOR
  // the same properties as concurrent assertions, for simulation
  window_rows :
  assume property (@(posedge clk_i) disable iff (!rst_n)
      window_write |-> rows_in != '0 && rows_in <= WindowW'(MaxWindow));

  credits_owned :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ring.credits_free == count_t'(Credits) - held_q);
  runs_owned :
  assert property (@(posedge clk_i) disable iff (!rst_n) ring.runs_free == 3'(Runs) - runs_held_q);
  desc_written :
  assert property (@(posedge clk_i) disable iff (!rst_n) ebuf.desc_valid |-> queued_q != '0);
  desc_between_windows :
  assert property (@(posedge clk_i) disable iff (!rst_n) ebuf.desc_valid |-> !open_q);
  desc_kind_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_take |-> ebuf.desc.is_run == written_run[read_index_q]);
  item_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_n) ebuf.item_valid |-> open_q);
  window_drained :
  assert property (@(posedge clk_i) disable iff (!rst_n) open_q |-> drain_wait_q <= drain_bound);
  desc_offered :
  assert property (@(posedge clk_i) disable iff (!rst_n) offer_wait_q <= count_t'(OfferBound));
`endif

  // the bounds are reached, so they are the worst case within the depth
  localparam int Reaches = 5;

  logic [Reaches-1:0] reach;

  assign reach[0] = open_q && window_end && drain_wait_q == drain_bound &&
      rows_q == count_t'(MaxWindow);
  assign reach[1] = offer_wait_q == count_t'(OfferBound);
  assign reach[2] = credit_take && ring.credits_free == count_t'(1);
  assign reach[3] = desc_take && ebuf.desc.is_run && queued_q > count_t'(1);
  assign reach[4] = credit_take && credit_back;

  always @(posedge clk_i) begin
    if (rst_n) begin
      cover (reach[0]);
      cover (reach[1]);
      cover (reach[2]);
      cover (reach[3]);
      cover (reach[4]);
    end
  end

`ifdef VERILATOR
  for (genvar index = 0; index < Reaches; index++) begin : gen_reach
    cover property (@(posedge clk_i) disable iff (!rst_n) reach[index]);
  end
`endif

endmodule
