module sey_tmr_reg #(
    parameter int Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o,
    output logic             mismatch_o
);

  localparam int Copies = 3;

  (* keep *)
  logic [Copies-1:0][Width-1:0] copy_q;
  // Kept so that the reset gate stays behind the vote. Merged into the vote's cone, the reset
  // value of some bits became a reconvergent function of the copies, which is correct in silicon
  // but stays unknown in a gate-level simulation that starts from X.
  (* keep *)
  logic [Width-1:0] next;

  // majority vote
  assign q_o = (copy_q[0] & copy_q[1]) | (copy_q[1] & copy_q[2]) | (copy_q[0] & copy_q[2]);
  assign mismatch_o = |((copy_q[0] ^ q_o) | (copy_q[1] ^ q_o) | (copy_q[2] ^ q_o));

  // every copy reloads the vote when not written, which corrects a single upset
  assign next = en_i ? d_i : q_o;

  // keep on the flops as well as on the variable, or synthesis merges the
  // three copies because they have the same inputs
  for (genvar copy = 0; copy < Copies; copy++) begin : gen_copy
    (* keep *)
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        copy_q[copy] <= ResetValue;
      end else begin
        copy_q[copy] <= next;
      end
    end
  end

endmodule
