module tb_fcmd_driver
  import tb_top_pkg::*;
(
    input  logic       clk_i,
    input  logic       throttle_i,
    output logic [7:0] fcmd_o,
    output logic       strobe_o
);

  int unsigned rng;
  int cycles = 0;
  int stretch = 0;

  // seed 1 keeps the stream that the figures of seed 1 were measured with
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 32'h0BAD_F00D ^ ((seed - 1) * 32'h9E37_79B9);
    if (rng == 0) rng = 32'h0BAD_F00D;
    fcmd_o   = '0;
    strobe_o = 1'b0;
  end

  // scheduled entries are {error mask[15:8], l1a[3], code[2:0]}
  always @(negedge clk_i) begin
    bit edge_is_strobe;
    int l1a, code;
    logic [7:0] mask;
    logic [7:0] cmd_byte;
    cycles++;
    if (strobe_shift != 0) begin
      stretch = strobe_shift;
      strobe_shift = 0;
    end
    edge_is_strobe = run && cycles >= 2 + stretch;
    if (edge_is_strobe) begin
      cycles  = 0;
      stretch = 0;
      w_now++;
      t_now_crossing = $time + 6250;
      if (w_now % 50000 == 0) $display("[tb] crossing %0d at %0t", w_now, $time);
      l1a  = 0;
      code = 0;
      mask = '0;
      if (sched_cmd.exists(w_now)) begin
        l1a  = int'(sched_cmd[w_now][3]);
        code = int'(sched_cmd[w_now][2:0]);
        mask = sched_cmd[w_now][15:8];
        sched_cmd.delete(w_now);
      end
      if (accept_ppm > 0 && (xorshift(rng) % 1000000) < accept_ppm) l1a = 1;
      if (fcmd_error_ppm > 0 && (xorshift(rng) % 1000000) < fcmd_error_ppm)
        mask ^= 8'(1 << (xorshift(rng) % 8));
      cmd_byte = sm_fcmd_encode(l1a, code) ^ mask;
      fcmd_o   = cmd_byte;
      strobe_o = !strobe_off;
      sm_crossing(w_now, t_now_crossing, int'(!strobe_off), int'(cmd_byte));
      void'(sm_throttle(w_now, int'(throttle_i)));
    end else begin
      strobe_o = 1'b0;
      fcmd_o   = 8'(xorshift(rng));
    end
  end

endmodule
