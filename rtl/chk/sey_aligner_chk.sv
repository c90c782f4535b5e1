module sey_aligner_chk
  import sey_pkg::*;
(
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                tick_i,
    input logic                                                write_i,
    input logic                                                strobe_i,
    input logic                                                discontinuity_i,
    input aligned_row_t                                        row_i,
    input logic                                                load_i,
    input logic         [     NumLinks-1:0][StubPositionW-1:0] position_i,
    input logic         [     NumLinks-1:0]                    restart_req_i,
    input logic         [              1:0]                    state_i,
    input logic         [          BxW-1:0]                    reference_i,
    input logic         [GlobalOffsetW-1:0]                    offset_i,
    input logic         [GlobalOffsetW-1:0]                    cfg_offset_i,
    input logic         [     NumLinks-1:0][              1:0] link_state_i,
    input logic         [     NumLinks-1:0][       DelayW-1:0] delay_i
);

  localparam logic [1:0] StateRunning = 2'd2;
  localparam logic [1:0] LinkAligned = 2'd1;
  localparam int TotalDelayMax = AutoDelayMax + (1 << GlobalOffsetW) - 1;

  // crossings and row strobes as the checker counts them
  logic                     crossing_seen_q;
  logic [              1:0] strobes_q;
  logic [GlobalOffsetW-1:0] offset_seen_q;
  logic [              2:0] offset_moved_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crossing_seen_q <= 1'b0;
      strobes_q       <= '0;
      offset_seen_q   <= '0;
      offset_moved_q  <= '0;
    end else begin
      if (tick_i) begin
        crossing_seen_q <= 1'b1;
        strobes_q       <= '0;
        offset_seen_q   <= cfg_offset_i;
        offset_moved_q  <= {offset_moved_q[1:0], cfg_offset_i != offset_seen_q};
      end else if (strobe_i && strobes_q != '1) begin
        strobes_q <= strobes_q + 1'b1;
      end
    end
  end

  // one row strobe per crossing, in the xing cycle after the tick
  strobe_at_xing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i |-> write_i);

  strobe_every_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_i && crossing_seen_q |-> strobes_q == 2'd1);

  strobe_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i |=> !strobe_i);

  discontinuity_at_xing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discontinuity_i |-> strobe_i);

  // a new global offset in crossing A marks the row of A + 2
  offset_discontinuity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      strobe_i && offset_moved_q[2] |-> discontinuity_i);

  offset_discontinuity_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) strobe_i && offset_moved_q[2]);

  // the row changes only after a tick
  row_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tick_i |=> $stable(row_i));

  // the delay line writes in the xing cycle and reads in the tick cycle
  ram_phases_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tick_i && write_i));

  restart_single_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |restart_req_i |=> restart_req_i == '0);

  reference_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_i == StateRunning ##1 state_i == StateRunning |-> $stable(
      reference_i
  ));

  // the tables load with the row register
  table_load_with_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i == tick_i);

  for (genvar link = 0; link < NumLinks; link++) begin : g_link
    // position field of payload bits 21:14, stub bits 22:16 and 14
    table_position_of_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        load_i |=> {row_i[link].stub[22:16], row_i[link].stub[14]} == $past(
        position_i[link]
    ));

    masked_zero_stub :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        row_i[link].status == StatusMasked |-> row_i[link].stub == '0);

    aligned_delay_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        link_state_i[link] == LinkAligned |->
        delay_i[link] - DelayW'(offset_i) <= DelayW'(AutoDelayMax) &&
        delay_i[link] <= DelayW'(TotalDelayMax));
  end

endmodule
