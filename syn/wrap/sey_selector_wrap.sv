module sey_selector_wrap
  import sey_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  aligned_row_t              row_i,
    input  logic                      strobe_i,
    output logic         [FrameW-1:0] frame_o,
    output logic                      strobe_o
);

  sey_aligned_if aligned ();

  assign aligned.row           = row_i;
  assign aligned.strobe        = strobe_i;
  // the selector reads neither
  assign aligned.bx            = '0;
  assign aligned.discontinuity = 1'b0;

  sey_selector u_selector (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .aligned (aligned),
      .frame_o (frame_o),
      .strobe_o(strobe_o)
  );

endmodule
