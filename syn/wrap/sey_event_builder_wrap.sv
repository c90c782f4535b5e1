module sey_event_builder_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  cfg_t                   cfg_i,
    input  logic                   desc_valid_i,
    output logic                   desc_ready_o,
    input  desc_t                  desc_i,
    input  logic                   desc_error_i,
    input  logic                   desc_run_i,
    input  logic                   item_valid_i,
    output logic                   item_ready_o,
    input  logic                   item_is_xing_i,
    input  logic                   item_last_i,
    input  logic    [ StreamW-1:0] item_data_i,
    input  logic                   item_errored_i,
    input  logic    [LinkIdxW-1:0] item_link_i,
    input  logic                   item_ring_error_i,
    output logic                   frag_valid_o,
    input  logic                   frag_ready_i,
    output logic    [ StreamW-1:0] frag_data_o,
    output logic                   frag_last_o,
    output return_e                frag_kind_o,
    output logic                   truncated_o,
    output logic                   desc_error_o,
    output logic                   evt_mismatch_o,
    output logic                   seu_o
);

  sey_cfg_if cfg ();
  sey_ebuf_if ebuf ();
  sey_frag_if frag ();

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_i),
      .cfg  (cfg)
  );

  assign ebuf.desc_valid      = desc_valid_i;
  assign desc_ready_o         = ebuf.desc_ready;
  assign ebuf.desc            = desc_i;
  assign ebuf.desc_error      = desc_error_i;
  assign ebuf.desc_run        = desc_run_i;
  assign ebuf.item_valid      = item_valid_i;
  assign item_ready_o         = ebuf.item_ready;
  assign ebuf.item_is_xing    = item_is_xing_i;
  assign ebuf.item_last       = item_last_i;
  assign ebuf.item_data       = item_data_i;
  assign ebuf.item_errored    = item_errored_i;
  assign ebuf.item_link       = item_link_i;
  assign ebuf.item_ring_error = item_ring_error_i;

  assign frag_valid_o         = frag.valid;
  assign frag.ready           = frag_ready_i;
  assign frag_data_o          = frag.data;
  assign frag_last_o          = frag.last;
  assign frag_kind_o          = frag.kind;

  sey_event_builder u_event_builder (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg           (cfg),
      .ebuf          (ebuf),
      .frag          (frag),
      .truncated_o   (truncated_o),
      .desc_error_o  (desc_error_o),
      .evt_mismatch_o(evt_mismatch_o),
      .seu_o         (seu_o)
  );

endmodule
