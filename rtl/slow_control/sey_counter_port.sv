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
    input  logic [    NumLinks-1:0][            CounterW-1:0]               prbs_error_i,
    output logic [    NumLinks-1:0]                                         prbs_error_clear_o,
    input  logic [    NumLinks-1:0][            CounterW-1:0]               prbs_lock_loss_i,
    output logic [    NumLinks-1:0]                                         prbs_lock_loss_clear_o,
    input  logic [OutputCounters-1:0][            CounterW-1:0]             output_counter_i,
    output logic [OutputCounters-1:0]                                       output_clear_o,
    output logic [    CounterW-1:0]                                         data_o
);

  localparam int NumRx = NumLinks * RxCountersPerLink;
  localparam int NumAlign = NumLinks * AlignCountersPerLink;
  localparam int MonEnd = CounterBaseMonitor + NumMonEvents;
  localparam int NumHigh = NumCounters - CounterBasePrbsError;

  // the packed counter arrays are already in index order: 6n + k, then 4n + k
  logic [NumCounters-1:0][CounterW-1:0] counters;
  logic [MonEnd-1:0] clear_low;
  logic [NumHigh-1:0] clear_high;
  logic [CounterW-1:0] data_q;

  assign counters = {
    output_counter_i,
    prbs_lock_loss_i,
    prbs_error_i,
    mon_counter_i,
    align_counter_i,
    rx_counter_i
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

  // clear decode, the unit counters up to the monitor and the PRBS and output counters above
  always_comb begin
    clear_low  = '0;
    clear_high = '0;
    if (clear_all_i) begin
      clear_low  = '1;
      clear_high = '1;
    end else if (clear_one_i) begin
      clear_low = MonEnd'(1) << clear_index_i;
      if (clear_index_i >= CounterSelW'(CounterBasePrbsError)) begin
        clear_high = NumHigh'(1) << (clear_index_i - CounterSelW'(CounterBasePrbsError));
      end
    end
  end

  assign rx_clear_o = clear_low[CounterBaseRx+:NumRx];
  assign align_clear_o = clear_low[CounterBaseAlign+:NumAlign];
  assign mon_clear_o = clear_low[CounterBaseMonitor+:NumMonEvents];
  assign prbs_error_clear_o = clear_high[0+:NumLinks];
  assign prbs_lock_loss_clear_o = clear_high[NumLinks+:NumLinks];
  assign output_clear_o = clear_high[2*NumLinks+:OutputCounters];
  assign data_o = data_q;

endmodule
