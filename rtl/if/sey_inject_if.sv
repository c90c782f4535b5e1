interface sey_inject_if;
  import sey_pkg::*;

  // pattern words for the row that the aligner registers at the next row strobe
  aligned_row_t                row;
  logic         [NumLinks-1:0] replace;

  modport src(output row, output replace);
  modport dst(input row, input replace);
endinterface
