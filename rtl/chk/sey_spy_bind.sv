bind sey_spy sey_spy_chk u_spy_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .xing_i     (xing_i),
    .phase_i    (phase_i),
    .strobe_i   (aligned.strobe),
    .capture_i  (capture),
    .ram_read_i (ram_req && !ram_we),
    .armed_i    (spy.armed),
    .triggered_i(spy.triggered),
    .done_i     (spy.done),
    .req_i      (spy.req),
    .ack_i      (spy.ack)
);
