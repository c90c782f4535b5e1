module sey_link_rx
  import sey_pkg::*;
#(
    // the index only names the instance in checker messages
    /* verilator lint_off UNUSEDPARAM */
    parameter int LinkIndex = 0
    /* verilator lint_on UNUSEDPARAM */
) (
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

  localparam int OrderSlipW = 4;
  localparam int EventW = 3;
  localparam int FifoDepth = 8;
  localparam int LevelW = $clog2(FifoDepth) + 1;

  typedef struct packed {
    rx_status_e status_first;
    rx_status_e status_second;
    logic       order_error;
    stub_t      stub;
  } entry_t;

  localparam int EntryW = $bits(entry_t);

  typedef struct packed {
    logic     pop;
    logic     flush;
    logic     underflow;
    rx_stub_t word;
  } read_t;

  localparam rx_stub_t RestartWord = '{
      present: 1'b0,
      rx_error: 1'b0,
      order_error: 1'b0,
      parity_error: 1'b0,
      restart: 1'b1,
      slip: 1'b0,
      stub: '0
  };

  localparam read_t ReadIdle = '{pop: 1'b0, flush: 1'b0, underflow: 1'b0, word: RestartWord};

  // receive side reset and configuration
  logic                  rx_rst_n;
  logic [OrderSlipW-1:0] rx_order_slip_sync;
  logic [OrderSlipW-1:0] rx_order_slip_last_q;
  logic [OrderSlipW-1:0] rx_order_slip;
  logic                  rx_order_slip_seu;

  sey_reset_sync u_rx_reset_sync (
      .clk_i (rx_clk_i),
      .rst_ni(rx_rst_ni),
      .rst_no(rx_rst_n)
  );

  sey_sync #(
      .Width     (OrderSlipW),
      .ResetValue(OrderSlipW'(4))
  ) u_order_slip_sync (
      .clk_i (rx_clk_i),
      .rst_ni(rx_rst_n),
      .d_i   (order_slip_i),
      .q_o   (rx_order_slip_sync)
  );

  // a write caught half-way can show a mixed value for one cycle, so the
  // threshold only takes a value seen in two consecutive cycles
  always_ff @(posedge rx_clk_i) begin
    if (!rx_rst_n) begin
      rx_order_slip_last_q <= OrderSlipW'(4);
    end else begin
      rx_order_slip_last_q <= rx_order_slip_sync;
    end
  end

  sey_tmr_reg #(
      .Width     (OrderSlipW),
      .ResetValue(OrderSlipW'(4))
  ) u_order_slip (
      .clk_i     (rx_clk_i),
      .rst_ni    (rx_rst_n),
      .en_i      (rx_order_slip_sync == rx_order_slip_last_q),
      .d_i       (rx_order_slip_sync),
      .q_o       (rx_order_slip),
      .mismatch_o(rx_order_slip_seu)
  );

  // status decode and word pairing
  logic                                   rx_entry_valid;
  entry_t                                 rx_entry;
  logic                                   rx_rephase;
  logic                                   rx_alive;
  logic   [RxCntFifoSlip-1:0][EventW-1:0] rx_event_gray;
  logic   [       EventW-1:0]             rx_seu_gray;
  logic                                   fifo_wr_seu;

  sey_link_rx_front #(
      .OrderSlipW(OrderSlipW),
      .EventW    (EventW)
  ) u_front (
      .clk_i          (rx_clk_i),
      .rst_ni         (rx_rst_n),
      .data_i         (rx_data_i),
      .dv_i           (rx_dv_i),
      .er_i           (rx_er_i),
      .sd_i           (rx_sd_i),
      .order_slip_i   (rx_order_slip),
      .seu_i          (fifo_wr_seu || rx_order_slip_seu),
      .entry_valid_o  (rx_entry_valid),
      .stub_o         (rx_entry.stub),
      .status_first_o (rx_entry.status_first),
      .status_second_o(rx_entry.status_second),
      .order_error_o  (rx_entry.order_error),
      .rephase_o      (rx_rephase),
      .alive_o        (rx_alive),
      .event_gray_o   (rx_event_gray),
      .seu_gray_o     (rx_seu_gray)
  );

  // clock crossing
  logic                fifo_flush;
  logic                fifo_pop;
  logic                fifo_open;
  logic                fifo_ready;
  logic                fifo_lost;
  logic                fifo_overflow;
  logic   [LevelW-1:0] fifo_level;
  entry_t              fifo_entry;
  logic                fifo_parity_error;
  logic                fifo_rd_seu;

  sey_async_fifo #(
      .Width(EntryW),
      .Depth(FifoDepth)
  ) u_fifo (
      .wr_clk_i         (rx_clk_i),
      .wr_rst_ni        (rx_rst_n),
      .wr_valid_i       (rx_entry_valid),
      .wr_data_i        (rx_entry),
      .wr_stop_i        (rx_rephase),
      .wr_seu_o         (fifo_wr_seu),
      .rd_clk_i         (clk_i),
      .rd_rst_ni        (rst_ni),
      .rd_flush_i       (fifo_flush),
      .rd_pop_i         (fifo_pop),
      .rd_open_o        (fifo_open),
      .rd_ready_o       (fifo_ready),
      .rd_lost_o        (fifo_lost),
      .rd_overflow_o    (fifo_overflow),
      .rd_level_o       (fifo_level),
      .rd_data_o        (fifo_entry),
      .rd_parity_error_o(fifo_parity_error),
      .rd_seu_o         (fifo_rd_seu)
  );

  // read decision, prepared one cycle ahead of each crossing
  logic  running_q;
  logic  running_d;
  logic  running_seu;
  read_t read_d;
  read_t read_q;
  logic  level_ok;

  assign level_ok = (fifo_level != '0) && (fifo_level <= LevelW'(FifoDepth));

  always_comb begin
    read_d = ReadIdle;
    if (fifo_lost) begin
      read_d.flush     = 1'b1;
      read_d.word.slip = fifo_overflow;
    end else if (fifo_ready && level_ok) begin
      read_d.pop = 1'b1;
      read_d.word.present = 1'b1;
      read_d.word.restart = 1'b0;
      read_d.word.rx_error     = (fifo_entry.status_first != RxNormal) ||
                                 (fifo_entry.status_second != RxNormal);
      read_d.word.order_error = fifo_entry.order_error;
      read_d.word.parity_error = fifo_parity_error;
      read_d.word.stub = fifo_entry.stub;
    end else if (fifo_ready && running_q) begin
      read_d.flush     = 1'b1;
      read_d.underflow = 1'b1;
    end else if (fifo_ready && (fifo_level != '0)) begin
      // pointers further apart than the depth cannot be trusted
      read_d.flush = 1'b1;
    end

    // a restart request flushes at this edge, so nothing may act on the old state
    if (restart_req_i) read_d = ReadIdle;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= ReadIdle;
    end else begin
      read_q <= read_d;
    end
  end

  assign fifo_pop   = xing_i && read_q.pop;
  assign fifo_flush = restart_req_i || (xing_i && read_q.flush);

  always_comb begin
    running_d = running_q;
    if (fifo_flush) begin
      running_d = 1'b0;
    end else if (fifo_pop) begin
      running_d = 1'b1;
    end
  end

  sey_tmr_reg #(
      .Width(1)
  ) u_running (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (running_d),
      .q_o       (running_q),
      .mismatch_o(running_seu)
  );

  // delivered word, held for the whole crossing
  rx_stub_t word_xing;
  rx_stub_t word_q;
  logic     error_event_q;

  // an underflow is a slip only if the write side still runs one cycle later,
  // because a stop sampled one cycle late looks like an underflow for that cycle
  always_comb begin
    word_xing = read_q.word;
    if (read_q.underflow && fifo_ready) word_xing.slip = 1'b1;
  end

  assign word_o = (rst_ni && xing_i) ? word_xing : word_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_q        <= RestartWord;
      error_event_q <= 1'b0;
    end else begin
      word_q <= word_o;
      error_event_q <= xing_i && (!word_o.present || word_o.rx_error || word_o.order_error ||
                                  word_o.parity_error || word_o.restart || word_o.slip);
    end
  end

  assign locked_o      = fifo_open && word_o.present && !word_o.rx_error;
  assign error_event_o = error_event_q;

  // counters and latched statuses
  logic                                 core_alive;
  logic [RxCntFifoSlip-1:0][EventW-1:0] core_event_gray;
  logic [       EventW-1:0]             core_seu_gray;
  logic                                 rx_seu;

  sey_sync #(
      .Width(1 + EventW + RxCntFifoSlip * EventW)
  ) u_event_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({rx_alive, rx_seu_gray, rx_event_gray}),
      .q_o   ({core_alive, core_seu_gray, core_event_gray})
  );

  sey_link_rx_counters #(
      .EventW(EventW)
  ) u_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alive_i        (core_alive),
      .event_gray_i   (core_event_gray),
      .seu_gray_i     (core_seu_gray),
      .slip_i         (xing_i && word_xing.slip),
      .counter_clear_i(counter_clear_i),
      .latched_clear_i(latched_clear_i),
      .counter_o      (counter_o),
      .latched_o      (latched_o),
      .seu_o          (rx_seu)
  );

  assign seu_o = running_seu || fifo_rd_seu || rx_seu;

endmodule
