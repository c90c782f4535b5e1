module sey_reset_sync #(
    parameter int Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // the chain has no reset of its own: it is the reset, and settles once the
  // raw reset has been low for Stages clock cycles
  logic [Stages-1:0] stage_q;

  if (Stages < 2) begin : gen_stages_check
    $error("sey_reset_sync needs at least two stages");
  end

  always_ff @(posedge clk_i) begin
    stage_q <= {stage_q[Stages-2:0], rst_ni};
  end

  assign rst_no = stage_q[Stages-1];

endmodule
