module sey_link_rx_chk
  import sey_pkg::*;
#(
    parameter int LinkIndex = 0,
    parameter int PtrW = 4,
    parameter int Depth = 8
) (
    // core side
    input logic                clk_i,
    input logic                rst_ni,
    input logic                xing_i,
    input rx_stub_t            word_o,
    input logic                restart_req_i,
    input logic     [     1:0] read_state,
    input logic                read_slot,
    input logic                read_proven,
    input logic                read_kept,
    input logic                read_choose,
    input logic                read_keep,
    input logic                read_long,
    input logic                read_row_edge,
    input logic                read_phase,
    input logic     [     1:0] read_lag,
    input logic                rd_flush,
    input logic                rd_pop,
    input logic     [PtrW-1:0] rd_ptr,
    input logic     [PtrW-1:0] rd_gray,
    input logic     [     1:0] rd_state,
    input logic     [     2:0] wr_state_sync,

    // receive side
    input logic                 rx_clk_i,
    input logic                 rx_rst_ni,
    input logic                 rx_rst_n,
    input logic [LinkWordW-1:0] rx_data,
    input logic [LinkWordW-1:0] wr_second_word,
    input logic                 wr_write,
    input logic [     PtrW-1:0] wr_ptr,
    input logic [     PtrW-1:0] wr_gray,
    input logic [          2:0] wr_state,
    input logic                 flush_req_sync
);

  localparam logic [2:0] WrIdle = 3'b000;
  localparam logic [2:0] WrAck = 3'b001;
  localparam logic [2:0] WrRun = 3'b011;
  localparam logic [2:0] WrStop = 3'b010;
  localparam int OverflowBit = 2;
  localparam logic [1:0] RdRelease = 2'b00;
  localparam logic [1:0] RdOpen = 2'b01;
  localparam logic [1:0] RdFlush = 2'b10;

  logic [PtrW-1:0] occupancy;
  logic            rx_active;
  logic [     2:0] rx_up_q;
  logic            rx_known;

  // the synchronized reset is unknown until the raw pin has been sampled twice
  assign rx_active = rx_rst_ni && rx_rst_n;

  // write state known: out of reset in one of the last three receive cycles, which
  // covers both cycles of the reset walk
  always_ff @(posedge rx_clk_i) begin
    rx_up_q <= {rx_up_q[1:0], rx_rst_n};
  end

  assign rx_known  = rst_ni && (rx_up_q != '0);

  assign occupancy = wr_ptr - rd_ptr;

  // delivery
  logic after_xing_q;

  always_ff @(posedge clk_i) begin
    after_xing_q <= xing_i;
  end

  word_read_point_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      word_o
  ) && word_o.present |-> $past(
      xing_i
  ) || $past(
      after_xing_q
  ))
  else $error("link %0d: word read outside the two cycles after a crossing start", LinkIndex);

  // once running, one read per crossing at the chosen cycle
  localparam logic [1:0] ReadRun = 2'd3;
  localparam logic [1:0] ReadMeasure = 2'd1;

  read_at_point_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_pop && (read_state == ReadRun) |-> read_slot)
  else $error("link %0d: read outside the read point", LinkIndex);

  // choice of the read point
  late_sample_seen_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (read_state == ReadMeasure) && read_proven);

  kept_phase_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_choose && read_keep |=> read_phase == $past(
      read_phase
  ))
  else $error("link %0d: kept read point moved to the other phase", LinkIndex);

  fresh_lag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_choose && !read_keep |-> read_lag == 2'd1)
  else $error("link %0d: fresh read point not one cycle after the early phase", LinkIndex);

  kept_lag_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_choose |-> (read_lag == 2'd1) || (read_lag == 2'd2))
  else $error("link %0d: read point more than two cycles after the early phase", LinkIndex);

  read_point_kept_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_choose && read_keep);

  read_point_kept_later_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_choose && read_keep && (read_lag == 2'd2));

  restart_chose_afresh_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_choose && read_kept && !read_keep);

  // sampling past eight entries
  long_measure_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_long |-> read_row_edge)
  else $error("link %0d: more than eight samples away from the row edge", LinkIndex);

  long_measure_kept_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) read_choose && read_long && read_keep);

  crossing_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xing_i |=> !xing_i)
  else $error("link %0d: crossing shorter than two cycles", LinkIndex);

  present_clean_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_o.present |-> !word_o.restart && !word_o.slip)
  else $error("link %0d: delivered word flagged as restart", LinkIndex);

  // no read of an empty entry
  read_not_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_pop && (wr_state == WrRun) |-> (occupancy != '0) && (occupancy <= PtrW'(Depth)))
  else $error("link %0d: read of an empty entry", LinkIndex);

  // flush handshake seen from the read side since the last flush request: acknowledged,
  // then the write side running again
  logic acked_q;
  logic resumed_q;
  logic popped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || rd_flush) begin
      acked_q   <= 1'b0;
      resumed_q <= 1'b0;
      popped_q  <= 1'b0;
    end else begin
      if (wr_state_sync == WrAck) begin
        acked_q <= 1'b1;
      end
      if (acked_q && wr_state_sync == WrRun) begin
        resumed_q <= 1'b1;
      end
      if (rd_pop) begin
        popped_q <= 1'b1;
      end
    end
  end

  read_open_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_pop |-> resumed_q)
  else $error("link %0d: read before the flush acknowledge and refill", LinkIndex);

  // first read after a flush
  read_first_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rd_pop && !popped_q);

  // no write to a full entry
  write_not_full_a :
  assert property (@(posedge rx_clk_i) disable iff (!rx_active || !rst_ni)
      wr_write && (rd_state == RdOpen) |-> occupancy < PtrW'(Depth))
  else $error("link %0d: write to a full entry", LinkIndex);

  // the second word of a pair goes into the FIFO at the edge that samples it
  write_at_sampling_edge_a :
  assert property (@(posedge rx_clk_i) disable iff (!rx_active) wr_write |-> wr_second_word == rx_data)
  else $error("link %0d: entry not written at the sampling edge", LinkIndex);

  write_running_a :
  assert property (@(posedge rx_clk_i) disable iff (!rx_active) wr_write |-> wr_state == WrRun)
  else $error("link %0d: write outside the running state", LinkIndex);

  // Gray pointers step one bit at a time; the write side rebases only while acknowledging
  rd_gray_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(rd_gray ^ $past(rd_gray)) <= 1)
  else $error("link %0d: read Gray pointer changed more than one bit", LinkIndex);

  wr_gray_step_a :
  assert property (@(posedge rx_clk_i) disable iff (!rx_active) $past(
      wr_state
  ) != WrAck |-> $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1)
  else $error("link %0d: write Gray pointer changed more than one bit", LinkIndex);

  // write state changes seen by the read side, also into a receive reset
  wr_state_step_a :
  assert property (@(posedge rx_clk_i) rx_known && !$past(
      wr_state[OverflowBit]
  ) |-> $countones(
      wr_state ^ $past(wr_state)
  ) <= 1)
  else $error("link %0d: write state changed more than one bit", LinkIndex);

  overflow_from_run_a :
  assert property (@(posedge rx_clk_i) rx_known && $rose(
      wr_state[OverflowBit]
  ) |-> $past(
      wr_state
  ) == WrRun)
  else $error("link %0d: overflow state entered other than from running", LinkIndex);

  reset_holds_pointer_a :
  assert property (@(posedge rx_clk_i) disable iff (!rst_ni) $past(
      rx_rst_n
  ) && !rx_rst_n && (wr_state == WrRun) |=> $stable(
      wr_gray
  ) && (wr_state == WrStop))
  else $error("link %0d: first receive reset cycle moved the write pointer", LinkIndex);

  // flush handshake ordering
  ack_after_req_a :
  assert property (@(posedge rx_clk_i) disable iff (!rx_active) (wr_state == WrAck) && ($past(
      wr_state
  ) != WrAck) |-> $past(
      flush_req_sync
  ))
  else $error("link %0d: acknowledge without a flush request", LinkIndex);

  run_after_release_a :
  assert property (@(posedge rx_clk_i) disable iff (!rx_active) (wr_state == WrRun) && ($past(
      wr_state
  ) != WrRun) |-> ($past(
      wr_state
  ) == WrAck) && !$past(
      flush_req_sync
  ))
  else $error("link %0d: writing started without a completed handshake", LinkIndex);

  req_falls_after_ack_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_state == RdRelease) && ($past(
      rd_state
  ) == RdFlush) |-> ($past(
      wr_state_sync
  ) == WrAck) && !$past(
      restart_req_i
  ))
  else $error("link %0d: flush request released before the acknowledge", LinkIndex);

  open_after_run_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rd_state == RdOpen) && ($past(
      rd_state
  ) != RdOpen) |-> ($past(
      rd_state
  ) == RdRelease) && ($past(
      wr_state_sync
  ) == WrRun))
  else $error("link %0d: read side opened without a running write side", LinkIndex);

  restart_flushes_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_req_i |=> rd_state == RdFlush)
  else $error("link %0d: restart request did not flush", LinkIndex);

  // cover points
  handshake_done_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_state == RdRelease) ##1 (rd_state == RdOpen));

  rebase_c :
  cover property (@(posedge rx_clk_i) disable iff (!rx_active)
      (wr_state == WrAck) ##1 (wr_state == WrRun));

  idle_after_run_c :
  cover property (@(posedge rx_clk_i) disable iff (!rx_active)
      (wr_state == WrRun) ##1 (wr_state == WrStop) ##1 (wr_state == WrIdle));

endmodule
