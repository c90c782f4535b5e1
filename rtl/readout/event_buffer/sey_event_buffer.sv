module sey_event_buffer
  import sey_pkg::*;
#(
    parameter int Links = NumLinks,
    parameter int Credits = WindowCredits,
    parameter int Runs = RunEntries,
    parameter int RingRows = RingDepth
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
           sey_cfg_if.unit                     cfg,
           sey_ring_if.buffer                  ring,
           sey_ebuf_if.buffer                  ebuf,
           sey_return_if.buffer                ret,
    output logic                               throttle_o,
    output logic              [    InUseW-1:0] in_use_o,
    output logic              [BufferMems-1:0] ecc_single_o,
    output logic              [BufferMems-1:0] ecc_double_o,
    output logic                               seu_o
);

  localparam int CountW = InUseW;
  localparam int RunsW = 3;

  typedef struct packed {
    logic [CountW-1:0] credits_used;
    logic [RunsW-1:0]  runs_used;
    logic              throttle;
  } credit_t;

  credit_t            credit_q;
  credit_t            credit_d;
  logic         [2:0] seu;

  // descriptor queue
  logic               queue_valid;
  desc_t              queue_desc;
  logic               queue_error;
  logic               queue_run;
  logic               take;
  logic               ring_busy;
  logic               ring_offer;
  logic               ring_begin;
  // only the ring position of a window and the count of a run are used here
  /* verilator lint_off UNUSEDSIGNAL */
  window_desc_t       window;
  run_desc_t          run;
  /* verilator lint_on UNUSEDSIGNAL */

  sey_ebuf_desc_queue u_desc_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (ring.desc_we),
      .write_desc_i(ring.desc),
      .valid_o     (queue_valid),
      .desc_o      (queue_desc),
      .error_o     (queue_error),
      .run_o       (queue_run),
      .take_i      (take),
      .ecc_single_o(ecc_single_o[1]),
      .ecc_double_o(ecc_double_o[1]),
      .seu_o       (seu[0])
  );

  // a descriptor is offered only once the items of the window before it are all taken
  assign ebuf.desc_valid = queue_valid && !ring_busy && rst_ni;
  assign ebuf.desc = queue_desc;
  assign ebuf.desc_error = queue_error;
  assign ebuf.desc_run = queue_run;
  assign take = ebuf.desc_valid && ebuf.desc_ready;
  assign window = window_desc_t'(queue_desc.body);
  assign run = run_desc_t'(queue_desc.body[RunDescW-1:0]);
  assign ring_offer = queue_valid && !queue_run;
  assign ring_begin = take && !queue_run && !queue_error;

  // row ring and zero suppression
  logic item_valid;

  sey_ebuf_ring #(
      .Links   (Links),
      .RingRows(RingRows)
  ) u_ring (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .write_i          (ring.row_we),
      .write_address_i  (ring.row_addr),
      .write_row_i      (ring.row),
      .offer_i          (ring_offer),
      .take_i           (take),
      .begin_i          (ring_begin),
      .start_i          (window.start),
      .rows_i           (window.rows),
      .busy_o           (ring_busy),
      .item_valid_o     (item_valid),
      .item_ready_i     (ebuf.item_ready),
      .item_is_xing_o   (ebuf.item_is_xing),
      .item_last_o      (ebuf.item_last),
      .item_data_o      (ebuf.item_data),
      .item_errored_o   (ebuf.item_errored),
      .item_link_o      (ebuf.item_link),
      .item_ring_error_o(ebuf.item_ring_error),
      .ecc_single_o     (ecc_single_o[0]),
      .ecc_double_o     (ecc_double_o[0]),
      .seu_o            (seu[1])
  );

  assign ebuf.item_valid = item_valid && rst_ni;

  // Credits and run entries come back from the outputs when a fragment's last word leaves. A run
  // of no events builds nothing, so its entry is returned when its descriptor is taken.
  logic              empty_run_return;
  logic [CountW-1:0] in_use;

  assign empty_run_return = take && queue_run && !queue_error && run.count == '0;
  assign in_use = credit_q.credits_used + CountW'(credit_q.runs_used);

  always_comb begin
    credit_d = credit_q;
    credit_d.credits_used = credit_q.credits_used + CountW'(ring.credit_take) -
        CountW'(ret.credits);
    credit_d.runs_used = credit_q.runs_used + RunsW'(ring.run_take) - RunsW'(ret.runs) -
        RunsW'(empty_run_return);
    if (in_use >= cfg.throttle_high) begin
      credit_d.throttle = 1'b1;
    end else if (in_use <= cfg.throttle_low) begin
      credit_d.throttle = 1'b0;
    end
  end

  sey_tmr_reg #(
      .Width($bits(credit_t))
  ) u_credit (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (credit_d),
      .q_o       (credit_q),
      .mismatch_o(seu[2])
  );

  assign ring.credits_free = CountW'(Credits) - credit_q.credits_used;
  assign ring.runs_free = RunsW'(Runs) - credit_q.runs_used;
  assign ring.in_use = in_use;
  assign in_use_o = in_use;
  assign throttle_o = credit_q.throttle && rst_ni;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seu_o <= 1'b0;
    end else begin
      seu_o <= |seu;
    end
  end

endmodule
