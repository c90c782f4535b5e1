module sey_counter_port
  import sey_pkg::*;
(
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    input  logic [ CounterSelW-1:0]                                         select_i,
    input  logic                                                            clear_all_i,
    input  logic                                                            clear_one_i,
    input  logic [ CounterSelW-1:0]                                         clear_index_i,
    input  logic [    NumLinks-1:0][   RxCountersPerLink-1:0][CounterW-1:0] rx_counter_i,
    output logic [    NumLinks-1:0][   RxCountersPerLink-1:0]               rx_clear_o,
    input  logic [    NumLinks-1:0][AlignCountersPerLink-1:0][CounterW-1:0] align_counter_i,
    output logic [    NumLinks-1:0][AlignCountersPerLink-1:0]               align_clear_o,
    input  logic [NumMonEvents-1:0][            CounterW-1:0]               mon_counter_i,
    output logic [NumMonEvents-1:0]                                         mon_clear_o,
    output logic [    CounterW-1:0]                                         data_o
);

  localparam int NumRx = NumLinks * RxCountersPerLink;
  localparam int NumAlign = NumLinks * AlignCountersPerLink;
  localparam int NumUsed = NumRx + NumAlign + NumMonEvents;

  // the packed counter arrays are already in index order: 6n + k, then 4n + k
  logic [NumCounters-1:0][CounterW-1:0] counters;
  logic [NumUsed-1:0] clear;
  logic [CounterW-1:0] data_q;

  assign counters = {
    {(NumCounters - NumUsed) * CounterW{1'b0}}, mon_counter_i, align_counter_i, rx_counter_i
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_q <= '0;
    end else if (select_i < CounterSelW'(NumCounters)) begin
      data_q <= counters[select_i];
    end else begin
      data_q <= '0;
    end
  end

  // clear decode
  assign clear = clear_all_i ? '1 : (clear_one_i ? (NumUsed'(1) << clear_index_i) : '0);

  assign rx_clear_o = clear[CounterBaseRx+:NumRx];
  assign align_clear_o = clear[CounterBaseAlign+:NumAlign];
  assign mon_clear_o = clear[CounterBaseMonitor+:NumMonEvents];
  assign data_o = data_q;

endmodule
