module sey_selector_wrap
  import sey_pkg::*, sey_wrap_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  aligned_row_t                            row_i,
    input  logic                                    strobe_i,
    input  logic         [NumLinks-1:0][AngleW-1:0] angle_i,
    input  logic         [NumLinks-1:0]             convert_i,
    output logic         [  FrameW-1:0]             frame_o,
    output logic                                    strobe_o
);

  sey_aligned_if aligned ();
  sey_coord_if coord ();

  aligned_t aligned_fields;

  // row fields the unit reads, others tied
  always_comb begin
    aligned_fields        = '0;
    aligned_fields.row    = row_i;
    aligned_fields.strobe = strobe_i;
  end

  // the table side of the coordinate interface, the aligner side tied
  assign coord.load     = 1'b0;
  assign coord.position = '0;
  assign coord.angle    = angle_i;
  assign coord.convert  = convert_i;

  sey_aligned_unpack u_aligned_unpack (
      .aligned_i(aligned_fields),
      .aligned  (aligned)
  );

  sey_selector u_selector (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .aligned (aligned),
      .coord   (coord),
      .frame_o (frame_o),
      .strobe_o(strobe_o)
  );

endmodule
