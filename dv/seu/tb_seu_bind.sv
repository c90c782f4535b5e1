// the netlist of gls_smoke has no voted register primitive to bind into
`ifndef SEY_GLS
bind sey_tmr_reg tb_seu_tmr_tap #(
    .Width(Width)
) u_seu_tap (
    .clk_i (clk_i),
    .copy_q(copy_q)
);
`endif
