// only the SEU build binds the taps, and the netlist of gls_smoke has no voted register primitive
`ifdef SEY_SEU_TAPS
bind sey_tmr_reg tb_seu_tmr_tap #(
    .Width(Width)
) u_seu_tap (
    .clk_i (clk_i),
    .copy_q(copy_q)
);
`endif
