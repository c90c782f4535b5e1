bind RM_IHPSG13_1P_256x32_c2_bm_bist tb_coord_tap u_coord_tap (
    .A_CLK (A_CLK),
    .A_MEN (A_MEN),
    .A_WEN (A_WEN),
    .A_REN (A_REN),
    .A_ADDR(A_ADDR),
    .A_DIN (A_DIN),
    .A_BM  (A_BM)
);
