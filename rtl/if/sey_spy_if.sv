interface sey_spy_if;
  import sey_pkg::*;

  // status
  logic                armed;
  logic                triggered;
  logic                done;
  logic [     BxW-1:0] trigger_bx;

  // read access, one request until its acknowledge
  logic                req;
  logic [SpyAddrW-1:0] addr;
  logic                ack;
  aligned_word_t       rdata;
  logic                rdata_error;
  logic                not_ready;

  modport unit(
      output armed,
      output triggered,
      output done,
      output trigger_bx,
      input req,
      input addr,
      output ack,
      output rdata,
      output rdata_error,
      output not_ready
  );
  modport ctrl(
      input armed,
      input triggered,
      input done,
      input trigger_bx,
      output req,
      output addr,
      input ack,
      input rdata,
      input rdata_error,
      input not_ready
  );
endinterface
