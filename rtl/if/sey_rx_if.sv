interface sey_rx_if;
  import sey_pkg::*;

  // core domain; each word holds for a whole crossing
  rx_stub_t [NumLinks-1:0] word;
  logic     [NumLinks-1:0] locked;
  logic     [NumLinks-1:0] restart_req;

  modport rx(output word, output locked, input restart_req);
  modport aligner(input word, input locked, output restart_req);
  modport monitor(input word);
endinterface
