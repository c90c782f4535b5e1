interface sey_return_if;
  import sey_pkg::*;

  // credits and run entries given back in this cycle, by last words accepted at the ports and
  // by flushes
  logic [ReturnCreditsW-1:0] credits;
  logic [   ReturnRunsW-1:0] runs;

  modport share(
      output credits,
      output runs
  );

  modport buffer(
      input credits,
      input runs
  );
endinterface
