bind sey_fast_cmd sey_fast_cmd_chk u_fast_cmd_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .strobe_i      (fcmd_strobe_i),
    .phase_i       (timing.phase),
    .xing_i        (timing.xing),
    .orbit_i       (cfg.orbit),
    .bx_i          (timing.bx),
    .evt_i         (timing.evt),
    .restarts_i    (timing.restarts),
    .l1a_i         (timing.l1a),
    .bc0_i         (timing.bc0),
    .bcr_i         (timing.bcr),
    .ecr_i         (timing.ecr),
    .resync_i      (timing.resync),
    .test_pulse_i  (timing.test_pulse),
    .rephase_i     (timing.rephase),
    .apply_shadow_i(timing.apply_shadow),
    .single_error_i(single_error_o),
    .double_error_i(double_error_o),
    .unused_code_i (unused_code_o),
    .missing_i     (strobe_missing_o),
    .misplaced_i   (strobe_misplaced_o),
    .bc0_mismatch_i(bc0_mismatch_o)
);

bind sey_fast_cmd_copy sey_fast_cmd_copy_chk u_fast_cmd_copy_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .source_xing_i (source.xing),
    .source_phase_i(source.phase),
    .xing_i        (timing.xing),
    .phase_i       (timing.phase)
);
