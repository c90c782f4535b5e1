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
  sey_timing_if unit_timing ();
  logic decoder_seu;
  logic copy_seu;

  sey_cfg_unpack u_cfg_unpack (
      .cfg_i(cfg_i),
      .cfg  (cfg)
  );

  // the outputs are those of one unit's copy of the timing, as every unit sees it
  assign timing.quiet      = quiet_i;
  assign unit_timing.quiet = quiet_i;
  assign phase_o           = unit_timing.phase;
  assign xing_o            = unit_timing.xing;
  assign bx_o              = unit_timing.bx;
  assign l1a_o             = unit_timing.l1a;
  assign evt_o             = unit_timing.evt;
  assign restarts_o        = unit_timing.restarts;
  assign bc0_o             = unit_timing.bc0;
  assign bcr_o             = unit_timing.bcr;
  assign ecr_o             = unit_timing.ecr;
  assign resync_o          = unit_timing.resync;
  assign test_pulse_o      = unit_timing.test_pulse;
  assign rephase_o         = unit_timing.rephase;
  assign apply_shadow_o    = unit_timing.apply_shadow;
  assign seu_o             = decoder_seu | copy_seu;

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
      .seu_o             (decoder_seu)
  );

  sey_fast_cmd_copy u_copy (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .source(timing),
      .timing(unit_timing),
      .seu_o (copy_seu)
  );

endmodule
