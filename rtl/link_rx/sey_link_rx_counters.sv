module sey_link_rx_counters
  import sey_pkg::*;
#(
    parameter int EventW = 3
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       alive_i,
    input  logic [    RxCntFifoSlip-1:0][  EventW-1:0] event_gray_i,
    input  logic [           EventW-1:0]               seu_gray_i,
    input  logic                                       slip_i,
    input  logic [RxCountersPerLink-1:0]               counter_clear_i,
    input  logic [RxCountersPerLink-1:0]               latched_clear_i,
    output logic [RxCountersPerLink-1:0][CounterW-1:0] counter_o,
    output logic [RxCountersPerLink-1:0]               latched_o,
    output logic                                       seu_o
);

  localparam int NumGray = RxCntFifoSlip + 1;
  localparam int SeuIndex = RxCntFifoSlip;

  function automatic logic [EventW-1:0] to_binary(logic [EventW-1:0] gray);
    logic [EventW-1:0] binary;
    binary[EventW-1] = gray[EventW-1];
    for (int bit_index = EventW - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  // receive-side counts, taken as differences so nothing is lost between samples
  logic [NumGray-1:0][EventW-1:0] count_now;
  logic [NumGray-1:0][EventW-1:0] count_base_q;
  logic [NumGray-1:0][EventW-1:0] delta;
  logic                           alive_q;
  logic                           alive_seu;

  // the first cycle of alive only loads the base, because after a core reset
  // alive and the running counts leave the synchronizer together
  sey_tmr_reg #(
      .Width(1)
  ) u_alive (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (alive_i),
      .q_o       (alive_q),
      .mismatch_o(alive_seu)
  );

  always_comb begin
    for (int index = 0; index < RxCntFifoSlip; index++) begin
      count_now[index] = to_binary(event_gray_i[index]);
    end
    count_now[SeuIndex] = to_binary(seu_gray_i);
    for (int index = 0; index < NumGray; index++) begin
      delta[index] = (alive_i && alive_q) ? count_now[index] - count_base_q[index] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    count_base_q <= count_now;
  end

  assign seu_o = rst_ni && ((delta[SeuIndex] != '0) || alive_seu);

  // saturating counters and latched bits
  logic [RxCountersPerLink-1:0][EventW-1:0] increment;
  logic [RxCountersPerLink-1:0][CounterW-1:0] counter_q;
  logic [RxCountersPerLink-1:0] latched_q;

  always_comb begin
    for (int index = 0; index < RxCntFifoSlip; index++) begin
      increment[index] = delta[index];
    end
    increment[RxCntFifoSlip] = EventW'(slip_i);
  end

  logic [RxCountersPerLink-1:0][CounterW:0] sum;

  always_comb begin
    for (int index = 0; index < RxCountersPerLink; index++) begin
      sum[index] = {1'b0, counter_q[index]} + (CounterW + 1)'(increment[index]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      counter_q <= '0;
      latched_q <= '0;
    end else begin
      for (int index = 0; index < RxCountersPerLink; index++) begin
        if (counter_clear_i[index]) begin
          counter_q[index] <= '0;
        end else if (sum[index][CounterW]) begin
          counter_q[index] <= '1;
        end else begin
          counter_q[index] <= sum[index][CounterW-1:0];
        end

        // a new event keeps the bit set against a clear in the same cycle
        if (increment[index] != '0) begin
          latched_q[index] <= 1'b1;
        end else if (latched_clear_i[index]) begin
          latched_q[index] <= 1'b0;
        end
      end
    end
  end

  assign counter_o = counter_q;
  assign latched_o = latched_q;

endmodule
