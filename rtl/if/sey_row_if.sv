interface sey_row_if;
  import sey_pkg::*;

  // row leaving the latency buffer, corrected; strobe once per crossing
  aligned_row_t row;
  logic         strobe;
  logic         stale;

  modport src(output row, output strobe, output stale);
  modport dst(input row, input strobe, input stale);
endinterface
