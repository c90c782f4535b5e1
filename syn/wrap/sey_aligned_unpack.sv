module sey_aligned_unpack
  import sey_wrap_pkg::*;
(
    input aligned_t aligned_i,
    sey_aligned_if.src aligned
);

  assign aligned.row           = aligned_i.row;
  assign aligned.strobe        = aligned_i.strobe;
  assign aligned.bx            = aligned_i.bx;
  assign aligned.discontinuity = aligned_i.discontinuity;
  assign aligned.out_of_sync   = aligned_i.out_of_sync;

endmodule
