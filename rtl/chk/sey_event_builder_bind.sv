bind sey_event_builder sey_event_builder_chk u_event_builder_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .desc_valid_i  (ebuf.desc_valid),
    .desc_ready_i  (ebuf.desc_ready),
    .desc_i        (ebuf.desc),
    .desc_error_i  (ebuf.desc_error),
    .item_valid_i  (ebuf.item_valid),
    .item_ready_i  (ebuf.item_ready),
    .item_is_xing_i(ebuf.item_is_xing),
    .item_last_i   (ebuf.item_last),
    .item_data_i   (ebuf.item_data),
    .item_errored_i(ebuf.item_errored),
    .item_link_i   (ebuf.item_link),
    .tdata_i       (m_axis_tdata_o),
    .tvalid_i      (m_axis_tvalid_o),
    .tready_i      (m_axis_tready_i),
    .tlast_i       (m_axis_tlast_o)
);
