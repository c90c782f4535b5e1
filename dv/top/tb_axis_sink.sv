module tb_axis_sink
  import tb_top_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_pin_ni,
    input  logic [31:0] tdata_i,
    input  logic        tvalid_i,
    input  logic        tlast_i,
    output logic        tready_o
);

  int unsigned rng = 32'h51AB_17C3;
  bit held = 0;
  logic [31:0] held_data;
  logic held_last;
  int reset_cycles = 0;
  int words_in_fragment = 0;

  initial tready_o = 1'b0;

  // outputs launched on one rising edge are checked and taken at the falling edge before the next
  always @(negedge clk_i) begin
    bit ready;
    reset_cycles = rst_pin_ni ? 0 : reset_cycles + 1;
    if (reset_cycles > 3) check(!tvalid_i, "m_axis_tvalid_o low while the core reset is held");

    // idle pins at 0, where only a failure is counted so that the pass total does not grow with
    // the run length
    if (!tvalid_i && (tdata_i != '0 || tlast_i))
      check(1'b0, "m_axis data and last 0 while m_axis_tvalid_o is low");

    if (!rst_pin_ni) begin
      tready_o = 1'b0;
      held = 0;
      words_in_fragment = 0;
    end else begin
      if (held) begin
        check(tvalid_i, "m_axis_tvalid_o held until ready");
        if (tvalid_i)
          check(tdata_i == held_data && tlast_i == held_last,
                "m_axis data and last held until ready");
      end else if (tvalid_i) begin
        sm_axis_present(int'(tlast_i));
      end
      ready = !tready_stall && (xorshift(rng) % 100) >= tready_low_pct;
      tready_o = ready;
      if (tvalid_i && ready) begin
        words_in_fragment++;
        void'(sm_axis_word(tdata_i, int'(tlast_i), $time + 6250));
        if (tlast_i) words_in_fragment = 0;
        held = 0;
      end else begin
        held = tvalid_i;
        held_data = tdata_i;
        held_last = tlast_i;
      end
    end
  end

endmodule
