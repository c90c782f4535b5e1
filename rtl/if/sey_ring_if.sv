interface sey_ring_if;
  import sey_pkg::*;

  // matcher writes rows and descriptors
  logic                         row_we;
  logic         [RingAddrW-1:0] row_addr;
  aligned_row_t                 row;
  logic                         desc_we;
  desc_t                        desc;
  logic                         credit_take;
  logic                         run_take;

  // event buffer reports what is free
  logic         [          6:0] credits_free;
  logic         [          2:0] runs_free;
  logic         [          6:0] in_use;

  modport matcher(
      output row_we,
      output row_addr,
      output row,
      output desc_we,
      output desc,
      output credit_take,
      output run_take,
      input credits_free,
      input runs_free,
      input in_use
  );

  modport buffer(
      input row_we,
      input row_addr,
      input row,
      input desc_we,
      input desc,
      input credit_take,
      input run_take,
      output credits_free,
      output runs_free,
      output in_use
  );
endinterface
