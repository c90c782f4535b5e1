module sey_pattern_chk
  import sey_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            xing_i,
    input logic                            after_xing_i,
    input aligned_row_t                    inject_row_i,
    input logic         [    NumLinks-1:0] replace_i,
    input logic                            inject_i,
    input logic         [    NumLinks-1:0] pattern_enable_i,
    input logic                            playback_read_i,
    input logic                            access_serve_i,
    input logic                            ram_req_i,
    input logic                            ram_we_i,
    input logic                            req_i,
    input logic                            we_i,
    input logic         [    LinkIdxW-1:0] link_i,
    input logic         [PatternAddrW-1:0] addr_i,
    input stub_t                           wdata_i,
    input logic                            ack_i,
    input logic                            playback_event_i,
    input logic                            access_event_i
);

  // the pattern row holds from the crossing strobe through the aligner's row register
  assert property (@(posedge clk_i) disable iff (!rst_ni) xing_i |=> $stable(
      {inject_row_i, inject_i}
  ));

  // only enabled links are replaced, and only while a row is played
  assert property (@(posedge clk_i) disable iff (!rst_ni) (replace_i & ~pattern_enable_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) replace_i != '0 |-> inject_i);

  // playback reads in the strobe cycle and accesses use the other
  assert property (@(posedge clk_i) disable iff (!rst_ni) playback_read_i |-> xing_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_serve_i |-> after_xing_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_req_i && ram_we_i |->
                   access_serve_i && we_i);

  // request handshake: held with its fields until the one-cycle acknowledge
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && !ack_i |=> req_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && !ack_i |=> $stable(
      {we_i, link_i, addr_i}
  ) && (!we_i || $stable(
      wdata_i
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |=> !ack_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i |-> $past(req_i, 2));

  // playback and read-back memory events never share a cycle, so each is counted
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(playback_event_i && access_event_i));

endmodule
