interface sey_pattern_access_if;
  import sey_pkg::*;

  logic                     req;
  logic                     we;
  logic  [    LinkIdxW-1:0] link;
  logic  [PatternAddrW-1:0] addr;
  stub_t                    wdata;
  logic                     ack;
  stub_t                    rdata;
  logic                     rdata_error;

  modport ctrl(
      output req,
      output we,
      output link,
      output addr,
      output wdata,
      input ack,
      input rdata,
      input rdata_error
  );
  modport unit(
      input req,
      input we,
      input link,
      input addr,
      input wdata,
      output ack,
      output rdata,
      output rdata_error
  );
endinterface
