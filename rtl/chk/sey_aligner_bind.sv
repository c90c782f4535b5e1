bind sey_aligner sey_aligner_chk u_aligner_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tick_i         (tick),
    .write_i        (write),
    .strobe_i       (aligned.strobe),
    .discontinuity_i(aligned.discontinuity),
    .row_i          (aligned.row),
    .load_i         (coord.load),
    .position_i     (coord.position),
    .restart_req_i  (rx.restart_req),
    .state_i        (stat.state),
    .reference_i    (stat.reference_arrival),
    .offset_i       (control.offset),
    .cfg_offset_i   (cfg.global_offset),
    .link_state_i   (stat.link_state),
    .delay_i        (stat.delay)
);
