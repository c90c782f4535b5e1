bind sey_latency_buffer sey_latency_buffer_chk #(
    .RowStrobeAfterXing(RowStrobeAfterXing)
) u_latency_buffer_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .xing_i            (timing.xing),
    .in_strobe_i       (aligned.strobe),
    .in_discontinuity_i(aligned.discontinuity),
    .in_row_i          (aligned.row),
    .cfg_depth_i       (cfg.depth),
    .ram_req_i         (ram_req),
    .ram_we_i          (write),
    .written_i         (written),
    .row_i             (row.row),
    .row_strobe_i      (row.strobe),
    .row_stale_i       (row.stale),
    .ecc_single_i      (ecc_single_o),
    .ecc_double_i      (ecc_double_o)
);
