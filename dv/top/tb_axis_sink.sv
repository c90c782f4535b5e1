module tb_axis_sink
  import tb_top_pkg::*;
#(
    parameter int Port = 0
) (
    input  logic        clk_i,
    input  logic        rst_pin_ni,
    input  logic [31:0] tdata_i,
    input  logic        tvalid_i,
    input  logic        tlast_i,
    output logic        tready_o
);

  localparam string Name = Port == 0 ? "m_axis" : "m1_axis";

  int unsigned rng = 32'h51AB_17C3 ^ (Port * 32'h2F6B_3D15);
  bit held = 0;
  logic [31:0] held_data;
  logic held_last;
  int reset_cycles = 0;
  int words_in_fragment = 0;
  longint w_cycle = -1;

  initial tready_o = 1'b0;

  // Outputs launched on one rising edge are checked and taken just after the falling edge before the
  // next. The step past the edge lets the fast-command driver report the crossing of that cycle to the
  // model first, so every handshake is placed in its own crossing.
  always @(negedge clk_i) begin
    bit ready;
    longint w_before;
    #1;
    w_before = w_cycle;
    w_cycle = w_now;
    reset_cycles = rst_pin_ni ? 0 : reset_cycles + 1;
    if (reset_cycles > 3)
      check(!tvalid_i, $sformatf("%s_tvalid_o low while the core reset is held", Name));

    // idle pins at 0, where only a failure is counted so that the pass total does not grow with
    // the run length
    if (!tvalid_i && (tdata_i != '0 || tlast_i))
      check(1'b0, $sformatf("%s data and last 0 while %s_tvalid_o is low", Name, Name));

    if (!rst_pin_ni) begin
      tready_o = 1'b0;
      held = 0;
      words_in_fragment = 0;
    end else begin
      if (held && !tvalid_i && sm_output_flush_pending(Port) != 0) begin
        // a flush acted in the cycle before: its valid falls without a handshake
        $display("[tb] %s: flush seen in crossing %0d, %0d words of a fragment sent before it", Name,
                 w_before, words_in_fragment);
        void'(sm_output_flushed(Port, w_before));
        words_in_fragment = 0;
      end else if (held) begin
        check(tvalid_i, $sformatf("%s_tvalid_o held until ready", Name));
        if (tvalid_i)
          check(tdata_i == held_data && tlast_i == held_last, $sformatf(
                "%s data and last held until ready", Name));
      end else if (tvalid_i) begin
        sm_axis_present_port(Port, int'(tlast_i));
      end
      ready = !port_tready_stall(Port) && (xorshift(rng) % 100) >= port_tready_low_pct(Port);
      tready_o = ready;
      if (tvalid_i && ready) begin
        words_in_fragment++;
        void'(sm_axis_word_port(Port, tdata_i, int'(tlast_i), $time + 6249));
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
