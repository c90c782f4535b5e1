module sey_pattern_wrap
  import sey_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            xing_i,
    input  logic                            test_pulse_i,
    input  logic         [    NumLinks-1:0] pattern_enable_i,
    input  logic         [             7:0] pattern_last_i,
    input  logic                            pattern_loop_i,
    input  logic                            pattern_on_test_pulse_i,
    input  logic                            pattern_start_i,
    input  logic                            pattern_stop_i,
    input  aligned_row_t                    row_i,
    input  logic                            strobe_i,
    input  logic         [         BxW-1:0] bx_i,
    input  logic                            discontinuity_i,
    output aligned_row_t                    row_o,
    output logic                            strobe_o,
    output logic         [         BxW-1:0] bx_o,
    output logic                            discontinuity_o,
    input  logic                            access_req_i,
    input  logic                            access_we_i,
    input  logic         [    LinkIdxW-1:0] access_link_i,
    input  logic         [PatternAddrW-1:0] access_addr_i,
    input  stub_t                           access_wdata_i,
    output logic                            access_ack_o,
    output stub_t                           access_rdata_o,
    output logic                            access_rdata_error_o,
    output logic                            ecc_single_o,
    output logic                            ecc_double_o,
    output logic                            playing_o,
    output logic                            seu_o
);

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_aligned_if aligned_in ();
  sey_aligned_if aligned_out ();
  sey_pattern_access_if access ();

  // the unit reads the crossing strobe and the test pulse only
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
    timing.test_pulse   = test_pulse_i;
    timing.rephase      = 1'b0;
    timing.apply_shadow = 1'b0;
    timing.quiet        = 1'b0;
  end

  // and the pattern fields of the configuration
  always_comb begin
    cfg.link_enable           = '0;
    cfg.pattern_enable        = pattern_enable_i;
    cfg.depth                 = '0;
    cfg.window                = '0;
    cfg.orbit                 = '0;
    cfg.global_offset         = '0;
    cfg.err_consecutive       = '0;
    cfg.err_in_span           = '0;
    cfg.order_slip            = '0;
    cfg.trunc_limit           = '0;
    cfg.throttle_high         = '0;
    cfg.throttle_low          = '0;
    cfg.pattern_last          = pattern_last_i;
    cfg.pattern_loop          = pattern_loop_i;
    cfg.pattern_on_test_pulse = pattern_on_test_pulse_i;
    cfg.align_timeout         = '0;
    cfg.realign               = 1'b0;
    cfg.pattern_start         = pattern_start_i;
    cfg.pattern_stop          = pattern_stop_i;
    cfg.clear_counters        = 1'b0;
    cfg.clear_latched         = 1'b0;
  end

  assign aligned_in.row           = row_i;
  assign aligned_in.strobe        = strobe_i;
  assign aligned_in.bx            = bx_i;
  assign aligned_in.discontinuity = discontinuity_i;
  assign row_o                    = aligned_out.row;
  assign strobe_o                 = aligned_out.strobe;
  assign bx_o                     = aligned_out.bx;
  assign discontinuity_o          = aligned_out.discontinuity;

  assign access.req               = access_req_i;
  assign access.we                = access_we_i;
  assign access.link              = access_link_i;
  assign access.addr              = access_addr_i;
  assign access.wdata             = access_wdata_i;
  assign access_ack_o             = access.ack;
  assign access_rdata_o           = access.rdata;
  assign access_rdata_error_o     = access.rdata_error;

  sey_pattern u_pattern (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timing      (timing),
      .cfg         (cfg),
      .aligned_in  (aligned_in),
      .aligned_out (aligned_out),
      .access      (access),
      .ecc_single_o(ecc_single_o),
      .ecc_double_o(ecc_double_o),
      .playing_o   (playing_o),
      .seu_o       (seu_o)
  );

endmodule
