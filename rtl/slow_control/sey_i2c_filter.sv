module sey_i2c_filter #(
    parameter int Samples = 5
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic line_i,
    output logic level_o,
    output logic seu_o
);

  localparam int CountW = $clog2(Samples);
  localparam logic [CountW-1:0] CountLast = CountW'(Samples - 1);

  typedef struct packed {
    logic              level;
    logic [CountW-1:0] count;
  } filter_t;

  // an idle bus is high, so the line starts released
  localparam filter_t FilterReset = '{level: 1'b1, count: '0};

  logic    line_sync;
  filter_t state_q;
  filter_t state_d;

  sey_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (line_i),
      .q_o   (line_sync)
  );

  // a new level is taken after Samples equal samples, which span 50 ns at 80 MHz
  always_comb begin
    state_d = state_q;
    if (line_sync == state_q.level) begin
      state_d.count = '0;
    end else if (state_q.count == CountLast) begin
      state_d.level = line_sync;
      state_d.count = '0;
    end else begin
      state_d.count = state_q.count + 1'b1;
    end
  end

  sey_tmr_reg #(
      .Width     ($bits(filter_t)),
      .ResetValue(FilterReset)
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (state_d),
      .q_o       (state_q),
      .mismatch_o(seu_o)
  );

  assign level_o = state_q.level;

endmodule
