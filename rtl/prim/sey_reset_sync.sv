module sey_reset_sync #(
    parameter int Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // The pin clears the chain asynchronously and also gates the output, so the
  // domain is reset from its first clock edge with the pin low, power-up
  // included. Release waits for Stages edges with the pin high.
  logic [Stages-1:0] stage_q;

  if (Stages < 2) begin : gen_stages_check
    $error("sey_reset_sync needs at least two stages");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = rst_ni & stage_q[Stages-1];

endmodule
