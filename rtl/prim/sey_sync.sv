module sey_sync #(
    parameter int Width = 1,
    parameter int Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Width-1:0] stage_q[Stages];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Stages; stage++) begin
        stage_q[stage] <= ResetValue;
      end
    end else begin
      stage_q[0] <= d_i;
      for (int stage = 1; stage < Stages; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign q_o = stage_q[Stages-1];

endmodule
