module sey_coord_port_chk
  import sey_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  addr_write_i,
    input logic                  data_write_i,
    input logic [    AngleW-1:0] write_angle_i,
    input logic [CoordWordW-1:0] write_code_i,
    input logic                  req_i,
    input logic                  we_i,
    input logic [  LinkIdxW-1:0] table_index_i,
    input logic [CoordAddrW-1:0] entry_i,
    input logic [CoordWordW-1:0] wdata_i,
    input logic                  ack_i
);

  function automatic logic [CoordCheckW-1:0] syndrome_of(logic [CoordWordW-1:0] word);
    logic [CoordCheckW-1:0] syndrome;
    logic [CoordCheckW-1:0] column;
    syndrome = word[CoordWordW-1:AngleW];
    for (int index = 0; index < AngleW; index++) begin
      column = CoordCheckW'(hsiao_column(CoordCheckW, index));
      if (word[index]) syndrome ^= column;
    end
    return syndrome;
  endfunction

  // A written angle is encoded as the register write commits. The held word is not checked,
  // because a testbench may upset it.
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_write_i |->
                   write_code_i[AngleW-1:0] == write_angle_i && syndrome_of(
      write_code_i
  ) == '0)
  else $error("coordinate write not encoded as the code word of the written angle");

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
