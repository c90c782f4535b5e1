module sey_link_rx_wrap
  import sey_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           rx_clk_i,
    input  logic                                           rx_rst_ni,
    input  logic     [        LinkWordW-1:0]               rx_data_i,
    input  logic                                           rx_dv_i,
    input  logic                                           rx_er_i,
    input  logic                                           rx_sd_i,
    input  logic                                           xing_i,
    input  logic     [                  3:0]               order_slip_i,
    input  logic                                           prbs_i,
    input  logic                                           restart_req_i,
    output rx_stub_t                                       word_o,
    output logic                                           locked_o,
    output logic     [RxCountersPerLink-1:0][CounterW-1:0] counter_o,
    input  logic     [RxCountersPerLink-1:0]               counter_clear_i,
    output logic     [RxCountersPerLink-1:0]               latched_o,
    input  logic     [RxCountersPerLink-1:0]               latched_clear_i,
    output logic                                           error_event_o,
    output logic                                           seu_o
);

  sey_link_rx #(
      .LinkIndex(0)
  ) u_link_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rx_clk_i       (rx_clk_i),
      .rx_rst_ni      (rx_rst_ni),
      .rx_data_i      (rx_data_i),
      .rx_dv_i        (rx_dv_i),
      .rx_er_i        (rx_er_i),
      .rx_sd_i        (rx_sd_i),
      .xing_i         (xing_i),
      .order_slip_i   (order_slip_i),
      .prbs_i         (prbs_i),
      .restart_req_i  (restart_req_i),
      .word_o         (word_o),
      .locked_o       (locked_o),
      .counter_o      (counter_o),
      .counter_clear_i(counter_clear_i),
      .latched_o      (latched_o),
      .latched_clear_i(latched_clear_i),
      .error_event_o  (error_event_o),
      .seu_o          (seu_o)
  );

endmodule
