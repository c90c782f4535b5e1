interface sey_aligned_if;
  import sey_pkg::*;

  // a new row in the cycle that strobe is high, held for the crossing
  aligned_row_t           row;
  logic                   strobe;
  logic         [BxW-1:0] bx;
  logic                   discontinuity;

  modport src(output row, output strobe, output bx, output discontinuity);
  modport dst(input row, input strobe, input bx, input discontinuity);
endinterface
