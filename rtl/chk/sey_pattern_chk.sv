module sey_pattern_chk
  import sey_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            xing_i,
    input logic                            after_xing_i,
    input logic                            in_strobe_i,
    input aligned_row_t                    in_row_i,
    input logic                            out_strobe_i,
    input aligned_row_t                    out_row_i,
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

  aligned_row_t                in_row_q;
  logic         [NumLinks-1:0] replaced_q;
  logic         [NumLinks-1:0] passed;
  logic                        waiting_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= in_strobe_i || (waiting_q && !xing_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_strobe_i) begin
      in_row_q   <= in_row_i;
      replaced_q <= {NumLinks{inject_i}} & pattern_enable_i;
    end
  end

  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      passed[link] = out_row_i[link] == in_row_q[link];
    end
  end

  // out at the first phase 0 after the row came in, which is the next cycle unless the crossing
  // is stretched
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_strobe_i == (xing_i && waiting_q));

  // rows arrive in the cycle after the crossing strobe
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_strobe_i |-> after_xing_i);

  // words that are not replaced pass unchanged
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_strobe_i |-> &(replaced_q | passed));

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
