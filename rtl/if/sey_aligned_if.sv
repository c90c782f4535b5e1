interface sey_aligned_if;
  import sey_pkg::*;

  // a new row in the cycle that strobe is high, held for the crossing
  aligned_row_t           row;
  logic                   strobe;
  logic         [BxW-1:0] bx;
  logic                   discontinuity;
  // link declared out of sync by its word in this row
  logic    [NumLinks-1:0] out_of_sync;

  modport src(output row, output strobe, output bx, output discontinuity, output out_of_sync);
  modport dst(input row, input strobe, input bx, input discontinuity, input out_of_sync);
endinterface
