module sey_fast_cmd_wrap
  import sey_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [FcmdW-1:0] fcmd_i,
    input  logic             fcmd_strobe_i,
    input  logic [  BxW-1:0] orbit_i,
    input  logic             quiet_i,
    output logic             phase_o,
    output logic             xing_o,
    output logic [  BxW-1:0] bx_o,
    output logic             l1a_o,
    output logic [ EvtW-1:0] evt_o,
    output logic             bc0_o,
    output logic             bcr_o,
    output logic             ecr_o,
    output logic             resync_o,
    output logic             test_pulse_o,
    output logic             rephase_o,
    output logic             apply_shadow_o,
    output logic             single_error_o,
    output logic             double_error_o,
    output logic             unused_code_o,
    output logic             strobe_missing_o,
    output logic             strobe_misplaced_o,
    output logic             bc0_mismatch_o,
    output logic             seu_o
);

  sey_cfg_if cfg ();
  sey_timing_if timing ();

  // the unit reads the orbit length only
  always_comb begin
    cfg.link_enable           = '0;
    cfg.pattern_enable        = '0;
    cfg.depth                 = '0;
    cfg.window                = '0;
    cfg.orbit                 = orbit_i;
    cfg.global_offset         = '0;
    cfg.err_consecutive       = '0;
    cfg.err_in_span           = '0;
    cfg.order_slip            = '0;
    cfg.trunc_limit           = '0;
    cfg.throttle_high         = '0;
    cfg.throttle_low          = '0;
    cfg.pattern_last          = '0;
    cfg.pattern_loop          = 1'b0;
    cfg.pattern_on_test_pulse = 1'b0;
    cfg.align_timeout         = '0;
    cfg.realign               = 1'b0;
    cfg.pattern_start         = 1'b0;
    cfg.pattern_stop          = 1'b0;
    cfg.clear_counters        = 1'b0;
    cfg.clear_latched         = 1'b0;
  end

  assign timing.quiet   = quiet_i;
  assign phase_o        = timing.phase;
  assign xing_o         = timing.xing;
  assign bx_o           = timing.bx;
  assign l1a_o          = timing.l1a;
  assign evt_o          = timing.evt;
  assign bc0_o          = timing.bc0;
  assign bcr_o          = timing.bcr;
  assign ecr_o          = timing.ecr;
  assign resync_o       = timing.resync;
  assign test_pulse_o   = timing.test_pulse;
  assign rephase_o      = timing.rephase;
  assign apply_shadow_o = timing.apply_shadow;

  sey_fast_cmd u_fast_cmd (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .fcmd_i            (fcmd_i),
      .fcmd_strobe_i     (fcmd_strobe_i),
      .cfg               (cfg),
      .timing            (timing),
      .single_error_o    (single_error_o),
      .double_error_o    (double_error_o),
      .unused_code_o     (unused_code_o),
      .strobe_missing_o  (strobe_missing_o),
      .strobe_misplaced_o(strobe_misplaced_o),
      .bc0_mismatch_o    (bc0_mismatch_o),
      .seu_o             (seu_o)
  );

endmodule
