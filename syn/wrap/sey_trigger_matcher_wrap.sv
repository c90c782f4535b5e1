module sey_trigger_matcher_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  cfg_t                         cfg_i,
    input  logic                         xing_i,
    input  logic         [      BxW-1:0] bx_i,
    input  logic                         l1a_i,
    input  logic         [     EvtW-1:0] evt_i,
    input  logic         [RestartsW-1:0] restarts_i,
    input  logic                         ecr_i,
    input  logic                         resync_i,
    output logic                         quiet_o,
    input  aligned_row_t                 row_i,
    input  logic                         strobe_i,
    input  logic                         stale_i,
    output logic                         row_we_o,
    output logic         [RingAddrW-1:0] row_addr_o,
    output aligned_row_t                 ring_row_o,
    output logic                         desc_we_o,
    output desc_t                        desc_o,
    output logic                         credit_take_o,
    output logic                         run_take_o,
    input  logic         [          6:0] credits_free_i,
    input  logic         [          2:0] runs_free_i,
    output logic                         accept_o,
    output logic                         lost_o,
    output logic                         seu_o
);

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_row_if row ();
  sey_ring_if ring ();

  timing_t timing_fields;

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_i),
      .cfg  (cfg)
  );

  // timing fields the unit reads, others tied
  always_comb begin
    timing_fields          = '0;
    timing_fields.xing     = xing_i;
    timing_fields.bx       = bx_i;
    timing_fields.l1a      = l1a_i;
    timing_fields.evt      = evt_i;
    timing_fields.restarts = restarts_i;
    timing_fields.ecr      = ecr_i;
    timing_fields.resync   = resync_i;
  end

  sey_timing_unpack u_timing_unpack (
      .timing_i(timing_fields),
      .timing  (timing)
  );

  assign quiet_o           = timing.quiet;

  assign row.row           = row_i;
  assign row.strobe        = strobe_i;
  assign row.stale         = stale_i;

  assign row_we_o          = ring.row_we;
  assign row_addr_o        = ring.row_addr;
  assign ring_row_o        = ring.row;
  assign desc_we_o         = ring.desc_we;
  assign desc_o            = ring.desc;
  assign credit_take_o     = ring.credit_take;
  assign run_take_o        = ring.run_take;
  assign ring.credits_free = credits_free_i;
  assign ring.runs_free    = runs_free_i;
  // the matcher does not read the buffer occupancy
  assign ring.in_use       = '0;

  sey_trigger_matcher u_trigger_matcher (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .timing  (timing),
      .cfg     (cfg),
      .row     (row),
      .ring    (ring),
      .accept_o(accept_o),
      .lost_o  (lost_o),
      .seu_o   (seu_o)
  );

endmodule
