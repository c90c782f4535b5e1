module sey_event_buffer_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  cfg_t                              cfg_i,
    input  logic                              row_we_i,
    input  logic         [     RingAddrW-1:0] row_addr_i,
    input  aligned_row_t                      row_i,
    input  logic                              desc_we_i,
    input  desc_t                             desc_i,
    input  logic                              credit_take_i,
    input  logic                              run_take_i,
    output logic         [               6:0] credits_free_o,
    output logic         [               2:0] runs_free_o,
    output logic                              desc_valid_o,
    input  logic                              desc_ready_i,
    output desc_t                             desc_o,
    output logic                              desc_error_o,
    output logic                              desc_run_o,
    output logic                              item_valid_o,
    input  logic                              item_ready_i,
    output logic                              item_is_xing_o,
    output logic                              item_last_o,
    output logic         [       StreamW-1:0] item_data_o,
    output logic                              item_errored_o,
    output logic         [      LinkIdxW-1:0] item_link_o,
    output logic                              item_ring_error_o,
    input  logic         [ReturnCreditsW-1:0] ret_credits_i,
    input  logic         [   ReturnRunsW-1:0] ret_runs_i,
    output logic                              throttle_o,
    output logic         [               6:0] in_use_o,
    output logic         [               1:0] ecc_single_o,
    output logic         [               1:0] ecc_double_o,
    output logic                              seu_o
);

  sey_cfg_if cfg ();
  sey_ring_if ring ();
  sey_ebuf_if ebuf ();
  sey_return_if ret ();

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_i),
      .cfg  (cfg)
  );

  assign ring.row_we       = row_we_i;
  assign ring.row_addr     = row_addr_i;
  assign ring.row          = row_i;
  assign ring.desc_we      = desc_we_i;
  assign ring.desc         = desc_i;
  assign ring.credit_take  = credit_take_i;
  assign ring.run_take     = run_take_i;
  assign credits_free_o    = ring.credits_free;
  assign runs_free_o       = ring.runs_free;

  assign desc_valid_o      = ebuf.desc_valid;
  assign ebuf.desc_ready   = desc_ready_i;
  assign desc_o            = ebuf.desc;
  assign desc_error_o      = ebuf.desc_error;
  assign desc_run_o        = ebuf.desc_run;
  assign item_valid_o      = ebuf.item_valid;
  assign ebuf.item_ready   = item_ready_i;
  assign item_is_xing_o    = ebuf.item_is_xing;
  assign item_last_o       = ebuf.item_last;
  assign item_data_o       = ebuf.item_data;
  assign item_errored_o    = ebuf.item_errored;
  assign item_link_o       = ebuf.item_link;
  assign item_ring_error_o = ebuf.item_ring_error;

  assign ret.credits       = ret_credits_i;
  assign ret.runs          = ret_runs_i;

  sey_event_buffer u_event_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg         (cfg),
      .ring        (ring),
      .ebuf        (ebuf),
      .ret         (ret),
      .throttle_o  (throttle_o),
      .in_use_o    (in_use_o),
      .ecc_single_o(ecc_single_o),
      .ecc_double_o(ecc_double_o),
      .seu_o       (seu_o)
  );

endmodule
