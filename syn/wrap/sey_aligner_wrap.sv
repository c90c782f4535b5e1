module sey_aligner_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
#(
    parameter int Links = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic xing_i,
    input logic [BxW-1:0] bx_i,
    input logic resync_i,
    input logic rephase_i,
    input rx_stub_t [Links-1:0] word_i,
    input logic [Links-1:0] locked_i,
    input aligned_word_t [Links-1:0] inject_row_i,
    input logic [Links-1:0] inject_replace_i,
    output logic [Links-1:0] restart_req_o,
    output aligned_word_t [Links-1:0] row_o,
    output logic strobe_o,
    output logic coord_load_o,
    output logic [Links-1:0][StubPositionW-1:0] coord_position_o,
    output logic [BxW-1:0] bx_o,
    output logic discontinuity_o,
    output logic [Links-1:0] row_out_of_sync_o,
    output logic [1:0] state_o,
    output logic timeout_o,
    output logic done_o,
    output logic [BxW-1:0] reference_arrival_o,
    output logic [BxW-1:0] reference_bx_o,
    output logic [Links-1:0] masked_o,
    output logic [Links-1:0] out_of_range_o,
    output logic [Links-1:0][DelayW-1:0] delay_o,
    output logic [Links-1:0][1:0] link_state_o,
    output logic [Links-1:0][BxW-1:0] arrival_o,
    output logic [Links-1:0][AlignCountersPerLink-1:0][CounterW-1:0] counter_o,
    input logic [Links-1:0][AlignCountersPerLink-1:0] counter_clear_i,
    output logic ecc_single_o,
    output logic ecc_double_o,
    output logic link_error_o,
    output logic out_of_sync_o,
    output logic found_out_of_range_o,
    output logic align_timeout_o,
    output logic seu_o
);

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_rx_if rx ();
  sey_aligned_if aligned ();
  sey_coord_if coord ();
  sey_inject_if inject ();
  sey_align_stat_if stat ();

  timing_t timing_fields;

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_i),
      .cfg  (cfg)
  );

  // timing fields the unit reads, others tied
  always_comb begin
    timing_fields         = '0;
    timing_fields.xing    = xing_i;
    timing_fields.bx      = bx_i;
    timing_fields.resync  = resync_i;
    timing_fields.rephase = rephase_i;
  end

  sey_timing_unpack u_timing_unpack (
      .timing_i(timing_fields),
      .timing  (timing)
  );

  // the table side of the coordinate interface is tied
  assign coord.angle   = '0;
  assign coord.convert = '0;

  // the links past Links are left out and idle
  always_comb begin
    rx.word                       = '0;
    rx.locked                     = '0;
    inject.row                    = '0;
    inject.replace                = '0;
    stat.counter_clear            = '0;
    rx.word[Links-1:0]            = word_i;
    rx.locked[Links-1:0]          = locked_i;
    inject.row[Links-1:0]         = inject_row_i;
    inject.replace[Links-1:0]     = inject_replace_i;
    stat.counter_clear[Links-1:0] = counter_clear_i;
  end

  assign restart_req_o       = rx.restart_req[Links-1:0];

  assign row_o               = aligned.row[Links-1:0];
  assign strobe_o            = aligned.strobe;
  assign coord_load_o        = coord.load;
  assign coord_position_o    = coord.position[Links-1:0];
  assign bx_o                = aligned.bx;
  assign discontinuity_o     = aligned.discontinuity;
  assign row_out_of_sync_o   = aligned.out_of_sync[Links-1:0];

  assign state_o             = stat.state;
  assign timeout_o           = stat.timeout;
  assign done_o              = stat.done;
  assign reference_arrival_o = stat.reference_arrival;
  assign reference_bx_o      = stat.reference_bx;
  assign masked_o            = stat.masked[Links-1:0];
  assign out_of_range_o      = stat.out_of_range[Links-1:0];
  assign delay_o             = stat.delay[Links-1:0];
  assign link_state_o        = stat.link_state[Links-1:0];
  assign arrival_o           = stat.arrival[Links-1:0];
  assign counter_o           = stat.counter[Links-1:0];

  sey_aligner #(
      .Links(Links)
  ) u_aligner (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .timing        (timing),
      .cfg           (cfg),
      .rx            (rx),
      .aligned       (aligned),
      .coord         (coord),
      .inject        (inject),
      .stat          (stat),
      .ecc_single_o  (ecc_single_o),
      .ecc_double_o  (ecc_double_o),
      .link_error_o  (link_error_o),
      .out_of_sync_o (out_of_sync_o),
      .out_of_range_o(found_out_of_range_o),
      .timeout_o     (align_timeout_o),
      .seu_o         (seu_o)
  );

endmodule
