module sey_fast_cmd_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  cfg_t                 cfg_i,
    input  logic [    FcmdW-1:0] fcmd_i,
    input  logic                 fcmd_strobe_i,
    input  logic                 quiet_i,
    output logic                 phase_o,
    output logic                 xing_o,
    output logic [      BxW-1:0] bx_o,
    output logic                 l1a_o,
    output logic [     EvtW-1:0] evt_o,
    output logic [RestartsW-1:0] restarts_o,
    output logic                 bc0_o,
    output logic                 bcr_o,
    output logic                 ecr_o,
    output logic                 resync_o,
    output logic                 test_pulse_o,
    output logic                 rephase_o,
    output logic                 apply_shadow_o,
    output logic                 single_error_o,
    output logic                 double_error_o,
    output logic                 unused_code_o,
    output logic                 strobe_missing_o,
    output logic                 strobe_misplaced_o,
    output logic                 bc0_mismatch_o,
    output logic                 seu_o
);

  sey_cfg_if cfg ();
  sey_timing_if timing ();

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_i),
      .cfg  (cfg)
  );

  assign timing.quiet   = quiet_i;
  assign phase_o        = timing.phase;
  assign xing_o         = timing.xing;
  assign bx_o           = timing.bx;
  assign l1a_o          = timing.l1a;
  assign evt_o          = timing.evt;
  assign restarts_o     = timing.restarts;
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
