bind sey_prbs_check sey_prbs_check_chk u_prbs_check_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .capture_i  (capture_i),
    .enable_i   (enable_i),
    .locked_i   (locked_o),
    .error_i    (error_o),
    .lock_loss_i(lock_loss_o)
);
