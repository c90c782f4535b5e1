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

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_i),
      .cfg  (cfg)
  );

  // the unit reads the crossing strobe only
  always_comb begin
    timing.phase        = 1'b0;
    timing.xing         = xing_i;
    timing.bx           = '0;
    timing.l1a          = 1'b0;
    timing.evt          = '0;
    timing.bc0          = 1'b0;
    timing.bcr          = 1'b0;
    timing.ecr          = 1'b0;
    timing.resync       = 1'b0;
    timing.test_pulse   = 1'b0;
    timing.rephase      = 1'b0;
    timing.apply_shadow = 1'b0;
    timing.quiet        = 1'b0;
  end

  assign aligned.row           = row_i;
  assign aligned.strobe        = strobe_i;
  // the latency buffer does not read the crossing number
  assign aligned.bx            = '0;
  assign aligned.discontinuity = discontinuity_i;
  assign row_o                 = row.row;
  assign strobe_o              = row.strobe;
  assign stale_o               = row.stale;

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
