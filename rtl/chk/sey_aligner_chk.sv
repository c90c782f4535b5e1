module sey_aligner_chk
  import sey_pkg::*;
#(
    parameter int Links  = NumLinks,
    parameter int TimerW = 16
) (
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
    input logic         [     NumLinks-1:0][       DelayW-1:0] delay_i,
    input rx_stub_t     [     NumLinks-1:0]                    word_i,
    input logic         [              2:0]                    fsm_i,
    input logic         [       TimerW-1:0]                    timer_i,
    input logic         [          BxW-1:0]                    orbit_i,
    input logic         [          BxW-1:0]                    arrival_count_i,
    input logic         [        Links-1:0]                    participating_i,
    input logic                                                running_i,
    input logic                                                realign_i,
    input logic                                                measure_i,
    input logic                                                freeze_i,
    input logic                                                admit_i,
    input logic                                                resync_i,
    input logic         [        Links-1:0]                    enable_i,
    input logic         [        Links-1:0][              1:0] lane_state_i,
    input logic         [        Links-1:0][          BxW-1:0] arrival_i,
    input logic         [        Links-1:0]                    known_i,
    input logic         [        Links-1:0]                    confirmed_i,
    input logic         [        Links-1:0]                    search_errored_i,
    input logic         [        Links-1:0]                    range_found_i
);

  localparam logic [1:0] StateRunning = 2'd2;
  localparam logic [1:0] LinkMasked = 2'd0;
  localparam logic [1:0] LinkAligned = 2'd1;
  localparam logic [1:0] LinkOutOfRange = 2'd2;
  localparam logic [2:0] FsmMeasure = 3'd1;
  localparam logic [2:0] FsmScan = 3'd2;
  localparam logic [2:0] FsmReference = 3'd3;
  localparam logic [2:0] FsmApply = 3'd4;
  localparam logic [2:0] FsmAdmit = 3'd5;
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

  // the arrivals scanned for the span are those held at the start of the crossing that ends
  // the measurement, and they stay so until the admission
  arrivals_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fsm_i inside {FsmScan, FsmReference, FsmApply, FsmAdmit} |-> $stable(
      arrival_i
  ));

  // before its limit the measurement waits for every link that takes part
  measure_waits_for_confirmed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tick_i && fsm_i == FsmMeasure && !realign_i && timer_i <= TimerW'({orbit_i, 1'b0}) &&
      (participating_i & enable_i & ~confirmed_i) != '0 |=> fsm_i == FsmMeasure);

  for (genvar link = 0; link < Links; link++) begin : g_lane
    logic           clean;
    logic           marker;
    logic           disagrees;
    logic [  BxW:0] held_delay;
    logic [BxW-1:0] held_arrival_q;
    logic           held_confirmed_q;

    assign clean = word_i[link].present & ~word_i[link].rx_error & ~word_i[link].order_error &
        ~word_i[link].parity_error & ~word_i[link].restart & ~word_i[link].slip;
    assign marker = stub_bc0(word_i[link].stub);

    // errored for the search as far as the word and the held arrival show it
    assign disagrees = ~clean | (known_i[link] & (marker != (arrival_count_i == arrival_i[link])));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        held_arrival_q   <= '0;
        held_confirmed_q <= 1'b0;
      end else if (tick_i) begin
        held_arrival_q   <= arrival_i[link];
        held_confirmed_q <= confirmed_i[link];
      end
    end

    confirmed_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) confirmed_i[link] |-> known_i[link]);

    // an aligned link never holds a confirmed arrival that gives another delay
    assign held_delay = ({1'b0, reference_i} + {1'b0, orbit_i} - {1'b0, arrival_i[link]}) %
        {1'b0, orbit_i};

    aligned_on_own_arrival :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_state_i[link] == LinkAligned && confirmed_i[link] |->
        held_delay + (BxW + 1)'(offset_i) == (BxW + 1)'(delay_i[link]));

    aligned_moved_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && running_i && lane_state_i[link] == LinkAligned && clean && marker &&
        known_i[link] && !confirmed_i[link] && arrival_count_i == arrival_i[link] &&
        word_i[link].stub[29:28] == 2'd0 && held_delay + (BxW + 1)'(offset_i) !=
        (BxW + 1)'(delay_i[link]));

    errored_seen :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && !measure_i && disagrees |-> search_errored_i[link]);

    // confirmed only by a clean word with the marker in the crossing of the held arrival
    confirmed_on_marker :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && !confirmed_i[link] |=> !confirmed_i[link] || $past(
        clean && marker && known_i[link] && arrival_count_i == arrival_i[link]
    ));

    // no marker gives or becomes the arrival while the arrivals are frozen
    frozen_arrival_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && freeze_i |=> arrival_i[link] == held_arrival_q);

    frozen_no_arrival :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && freeze_i && !known_i[link] |=> !known_i[link]);

    // admitted and readmitted only on a confirmed arrival
    aligned_on_confirmed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && lane_state_i[link] != LinkAligned && !confirmed_i[link] |=>
        lane_state_i[link] != LinkAligned);

    // no verdict of the search in a crossing whose word is errored for it
    search_verdict_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && running_i && !realign_i && enable_i[link] && lane_state_i[link] == LinkMasked &&
        search_errored_i[link] |=> lane_state_i[link] == LinkMasked);

    admit_out_of_range_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && admit_i && !realign_i && search_errored_i[link] |=>
        lane_state_i[link] != LinkOutOfRange);

    out_of_range_on_confirmed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_state_i[link] == LinkOutOfRange |-> confirmed_i[link]);

    // out of range exactly while the arrival stays confirmed
    out_of_range_while_confirmed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && running_i && !realign_i && !resync_i && enable_i[link] &&
        lane_state_i[link] == LinkOutOfRange |=>
        (lane_state_i[link] == LinkOutOfRange) == confirmed_i[link]);

    range_found_on_confirmed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        range_found_i[link] |-> running_i && confirmed_i[link] && lane_state_i[link] == LinkMasked &&
        !search_errored_i[link]);

    // the count marks exactly the verdicts of the search
    range_found_verdict :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && !realign_i && !admit_i && lane_state_i[link] == LinkMasked |=>
        (lane_state_i[link] == LinkOutOfRange) == $past(
        range_found_i[link]
    ));

    resync_restarts_out_of_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && running_i && !realign_i && resync_i && enable_i[link] &&
        lane_state_i[link] == LinkOutOfRange |=>
        lane_state_i[link] == LinkMasked && !known_i[link]);

    // a masked link keeps its run and its arrival over a Resync
    resync_keeps_masked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && running_i && !realign_i && resync_i && enable_i[link] &&
        lane_state_i[link] == LinkMasked && known_i[link] && !search_errored_i[link] |=>
        known_i[link] && arrival_i[link] == held_arrival_q &&
        (confirmed_i[link] || !held_confirmed_q));

    resync_keeps_masked_c :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        tick_i && running_i && !realign_i && resync_i && lane_state_i[link] == LinkMasked &&
        known_i[link] && !search_errored_i[link]);
  end

endmodule
