bind sey_selector sey_selector_chk #(
    .StrobeDelay(StrobeDelay)
) u_selector_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .row_i         (aligned.row),
    .strobe_i      (aligned.strobe),
    .angle_i       (coord.angle),
    .convert_i     (coord.convert),
    .frame_i       (frame_o),
    .frame_strobe_i(strobe_o)
);
