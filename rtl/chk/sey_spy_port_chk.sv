module sey_spy_port_chk
  import sey_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                req_i,
    input logic [SpyAddrW-1:0] addr_i,
    input logic                ack_i
);

  // request held with its address until acknowledged
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && !ack_i |=> req_i && $stable(
      addr_i
  ))
  else $error("spy request dropped or changed before ack");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |-> req_i)
  else $error("spy ack without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |=> !req_i)
  else $error("spy request held after its ack");

endmodule
