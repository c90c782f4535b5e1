module sey_coord_port_chk
  import sey_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  addr_write_i,
    input logic                  data_write_i,
    input logic                  req_i,
    input logic                  we_i,
    input logic [  LinkIdxW-1:0] table_index_i,
    input logic [CoordAddrW-1:0] entry_i,
    input logic [    AngleW-1:0] wdata_i,
    input logic                  ack_i
);

  // request held with its fields until acknowledged
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && !ack_i |=> req_i && $stable(
      we_i
  ) && $stable(
      table_index_i
  ) && $stable(
      entry_i
  ))
  else $error("coordinate request dropped or changed before ack");

  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && we_i && !ack_i |=> $stable(
      wdata_i
  ))
  else $error("coordinate write data changed before ack");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |-> req_i)
  else $error("coordinate ack without a request");

  // a committed access is requested from the next cycle, the first of its crossing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (addr_write_i || data_write_i) && !req_i |=> req_i)
  else $error("coordinate access not requested in the first cycle of its crossing");

  assert property (@(posedge clk_i) disable iff (!rst_ni) data_write_i && !req_i |=> we_i)
  else $error("coordinate write not requested first");

endmodule
