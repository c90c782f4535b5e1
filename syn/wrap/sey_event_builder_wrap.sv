module sey_event_builder_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  cfg_t                 cfg_i,
    input  logic                 desc_valid_i,
    output logic                 desc_ready_o,
    input  desc_t                desc_i,
    input  logic                 desc_error_i,
    input  logic                 item_valid_i,
    output logic                 item_ready_o,
    input  logic                 item_is_xing_i,
    input  logic                 item_last_i,
    input  logic  [ StreamW-1:0] item_data_i,
    input  logic                 item_errored_i,
    input  logic  [LinkIdxW-1:0] item_link_i,
    input  logic                 item_ring_error_i,
    output logic  [ StreamW-1:0] m_axis_tdata_o,
    output logic                 m_axis_tvalid_o,
    input  logic                 m_axis_tready_i,
    output logic                 m_axis_tlast_o,
    output logic                 fragment_o,
    output logic                 truncated_o,
    output logic                 desc_error_o,
    output logic                 evt_mismatch_o,
    output logic                 seu_o
);

  sey_cfg_if cfg ();
  sey_ebuf_if ebuf ();

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_i),
      .cfg  (cfg)
  );

  assign ebuf.desc_valid      = desc_valid_i;
  assign desc_ready_o         = ebuf.desc_ready;
  assign ebuf.desc            = desc_i;
  assign ebuf.desc_error      = desc_error_i;
  assign ebuf.item_valid      = item_valid_i;
  assign item_ready_o         = ebuf.item_ready;
  assign ebuf.item_is_xing    = item_is_xing_i;
  assign ebuf.item_last       = item_last_i;
  assign ebuf.item_data       = item_data_i;
  assign ebuf.item_errored    = item_errored_i;
  assign ebuf.item_link       = item_link_i;
  assign ebuf.item_ring_error = item_ring_error_i;

  sey_event_builder u_event_builder (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg            (cfg),
      .ebuf           (ebuf),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tlast_o (m_axis_tlast_o),
      .fragment_o     (fragment_o),
      .truncated_o    (truncated_o),
      .desc_error_o   (desc_error_o),
      .evt_mismatch_o (evt_mismatch_o),
      .seu_o          (seu_o)
  );

endmodule
