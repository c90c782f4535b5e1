module sey_latency_buffer_chk
  import sey_pkg::*;
#(
    parameter int RowStrobeAfterXing = 1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            xing_i,
    input logic                            in_strobe_i,
    input logic                            in_discontinuity_i,
    input logic                            ram_req_i,
    input logic                            ram_we_i,
    input logic         [LatencyAddrW-1:0] ram_addr_i,
    input logic         [LatencyAddrW-1:0] write_address_i,
    input logic         [LatencyAddrW-1:0] depth_i,
    input logic         [LatencyAddrW-1:0] written_i,
    input aligned_row_t                    row_i,
    input logic                            row_strobe_i,
    input logic                            row_stale_i
);

  logic                    ram_write;
  logic                    ram_read;
  logic                    started_q;
  logic                    read_seen_q;
  logic [LatencyAddrW-1:0] read_address_q;
  logic                    all_errored_zero;

  assign ram_write = ram_req_i && ram_we_i;
  assign ram_read  = ram_req_i && !ram_we_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q   <= 1'b0;
      read_seen_q <= 1'b0;
    end else begin
      started_q   <= started_q | in_strobe_i;
      read_seen_q <= read_seen_q | ram_read;
    end
    if (ram_read) begin
      read_address_q <= ram_addr_i;
    end
  end

  always_comb begin
    all_errored_zero = 1'b1;
    for (int link = 0; link < NumLinks; link++) begin
      all_errored_zero &= row_i[link].status == StatusErrored && row_i[link].stub == '0;
    end
  end

  // rows arrive in the crossing strobe cycle, one in every crossing once they have started
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_strobe_i |-> xing_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q && xing_i |-> in_strobe_i);

  // one write with the row and one read in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_write == in_strobe_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read == $past(in_strobe_i && rst_ni));

  // the row presented trails the write pointer by D
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_strobe_i && read_seen_q && $stable(
      depth_i
  ) && $past(
      $stable(depth_i)
  ) |-> read_address_q == write_address_i - depth_i);

  // fixed strobe position in the crossing
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_strobe_i |-> $past(
      xing_i, RowStrobeAfterXing
  ));

  // stale rows carry no data
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_strobe_i && row_stale_i |->
                   all_errored_zero);

  // the written count only grows, until a discontinuity restarts it
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !$past(
      in_strobe_i && in_discontinuity_i
  ) |-> written_i >= $past(
      written_i
  ));

endmodule
