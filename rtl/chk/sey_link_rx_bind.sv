bind sey_link_rx sey_link_rx_chk #(
    .LinkIndex(LinkIndex),
    .PtrW     (LevelW),
    .Depth    (FifoDepth)
) u_link_rx_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .xing_i        (xing_i),
    .word_o        (word_o),
    .restart_req_i (restart_req_i),
    .read_state    (read_q.state),
    .read_slot     (slot),
    .read_proven   (read_q.proven),
    .read_kept     (read_q.kept),
    .rd_flush      (u_fifo.rd_flush_i),
    .rd_pop        (u_fifo.rd_pop),
    .rd_ptr        (u_fifo.rd_ptr_q),
    .rd_gray       (u_fifo.rd_gray_q),
    .rd_state      (u_fifo.rd_state_raw),
    .wr_state_sync (u_fifo.wr_state_sync_raw),
    .rx_clk_i      (rx_clk_i),
    .rx_rst_ni     (rx_rst_ni),
    .rx_rst_n      (rx_rst_n),
    .wr_write      (u_fifo.wr_write),
    .wr_ptr        (u_fifo.wr_ptr_q),
    .wr_gray       (u_fifo.wr_gray_q),
    .wr_state      (u_fifo.wr_state_raw),
    .flush_req_sync(u_fifo.flush_req_sync)
);
