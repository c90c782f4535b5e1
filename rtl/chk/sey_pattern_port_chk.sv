module sey_pattern_port_chk
  import sey_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    req_i,
    input logic                    we_i,
    input logic [    LinkIdxW-1:0] link_i,
    input logic [PatternAddrW-1:0] addr_i,
    input logic [       StubW-1:0] wdata_i,
    input logic                    ack_i
);

  // request held with its fields until acknowledged
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && !ack_i |=> req_i && $stable(
      we_i
  ) && $stable(
      link_i
  ) && $stable(
      addr_i
  ))
  else $error("pattern request dropped or changed before ack");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && we_i && !ack_i |=> $stable(
      wdata_i
  ))
  else $error("pattern write data changed before ack");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |-> req_i)
  else $error("pattern ack without a request");

endmodule
