module sey_latency_buffer_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  cfg_t         cfg_i,
    input  logic         xing_i,
    input  aligned_row_t row_i,
    input  logic         strobe_i,
    input  logic         discontinuity_i,
    output aligned_row_t row_o,
    output logic         strobe_o,
    output logic         stale_o,
    output logic         ecc_single_o,
    output logic         ecc_double_o,
    output logic         seu_o
);

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_aligned_if aligned ();
  sey_row_if row ();

  timing_t  timing_fields;
  aligned_t aligned_fields;

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_i),
      .cfg  (cfg)
  );

  // timing fields the unit reads, others tied
  always_comb begin
    timing_fields      = '0;
    timing_fields.xing = xing_i;
  end

  sey_timing_unpack u_timing_unpack (
      .timing_i(timing_fields),
      .timing  (timing)
  );

  // row fields the unit reads, others tied
  always_comb begin
    aligned_fields               = '0;
    aligned_fields.row           = row_i;
    aligned_fields.strobe        = strobe_i;
    aligned_fields.discontinuity = discontinuity_i;
  end

  sey_aligned_unpack u_aligned_unpack (
      .aligned_i(aligned_fields),
      .aligned  (aligned)
  );

  assign row_o    = row.row;
  assign strobe_o = row.strobe;
  assign stale_o  = row.stale;

  sey_latency_buffer u_latency_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timing      (timing),
      .cfg         (cfg),
      .aligned     (aligned),
      .row         (row),
      .ecc_single_o(ecc_single_o),
      .ecc_double_o(ecc_double_o),
      .seu_o       (seu_o)
  );

endmodule
