bind sey_latency_buffer sey_latency_buffer_chk #(
    .RowStrobeAfterXing(RowStrobeAfterXing)
) u_latency_buffer_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .xing_i            (timing.xing),
    .in_strobe_i       (aligned.strobe),
    .in_discontinuity_i(aligned.discontinuity),
    .ram_req_i         (ram_req),
    .ram_we_i          (write),
    .ram_addr_i        (ram_addr),
    .write_address_i   (write_address),
    .depth_i           (depth),
    .written_i         (written),
    .row_i             (row.row),
    .row_strobe_i      (row.strobe),
    .row_stale_i       (row.stale)
);
