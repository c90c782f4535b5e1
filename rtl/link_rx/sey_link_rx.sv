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

  localparam int OrderSlipW = 4;
  localparam int EventW = 3;
  localparam int FifoDepth = 8;
  localparam int LevelW = $clog2(FifoDepth) + 1;
  // the read point is chosen from this many new entries after the FIFO starts, or
  // from up to SamplesLong when the link was last seen close to the row edge
  localparam int Samples = 8;
  localparam int SamplesLong = 32;
  localparam int SampleW = $clog2(SamplesLong) + 1;
  localparam int GapW = 3;
  localparam int LagW = 2;
  localparam int CountdownW = 3;
  localparam int LevelMax = 4;

  typedef struct packed {
    rx_status_e status_first;
    rx_status_e status_second;
    logic       order_error;
    stub_t      stub;
  } entry_t;

  localparam int EntryW = $bits(entry_t);

  localparam rx_stub_t RestartWord = '{
      present: 1'b0,
      rx_error: 1'b0,
      order_error: 1'b0,
      parity_error: 1'b0,
      restart: 1'b1,
      slip: 1'b0,
      stub: '0
  };

  // receive side reset and configuration
  logic                  rx_rst_n;
  logic [OrderSlipW-1:0] rx_order_slip_sync;
  logic [OrderSlipW-1:0] rx_order_slip_last_q;
  logic [OrderSlipW-1:0] rx_order_slip;
  logic [OrderSlipW-1:0] rx_order_slip_next;
  logic                  rx_order_slip_take;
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

  assign rx_order_slip_take = rx_order_slip_sync == rx_order_slip_last_q;

  sey_tmr_reg #(
      .Width     (OrderSlipW),
      .ResetValue(OrderSlipW'(4))
  ) u_order_slip (
      .clk_i     (rx_clk_i),
      .rst_ni    (rx_rst_n),
      .en_i      (rx_order_slip_take),
      .d_i       (rx_order_slip_sync),
      .q_o       (rx_order_slip),
      .mismatch_o(rx_order_slip_seu)
  );

  // The pairing judges a word before the edge that samples it, so it takes the value
  // the register loads at that edge. This keeps a word sampled one cycle after the
  // load on the new value.
  assign rx_order_slip_next = rx_order_slip_take ? rx_order_slip_sync : rx_order_slip;

  // PRBS mode, taken like the threshold
  logic rx_prbs_sync;
  logic rx_prbs_last_q;
  logic rx_prbs;
  logic rx_prbs_next;
  logic rx_prbs_take;
  logic rx_prbs_seu;

  sey_sync #(
      .Width(1)
  ) u_prbs_sync (
      .clk_i (rx_clk_i),
      .rst_ni(rx_rst_n),
      .d_i   (prbs_i),
      .q_o   (rx_prbs_sync)
  );

  always_ff @(posedge rx_clk_i) begin
    if (!rx_rst_n) begin
      rx_prbs_last_q <= 1'b0;
    end else begin
      rx_prbs_last_q <= rx_prbs_sync;
    end
  end

  assign rx_prbs_take = rx_prbs_sync == rx_prbs_last_q;

  sey_tmr_reg #(
      .Width(1)
  ) u_prbs (
      .clk_i     (rx_clk_i),
      .rst_ni    (rx_rst_n),
      .en_i      (rx_prbs_take),
      .d_i       (rx_prbs_sync),
      .q_o       (rx_prbs),
      .mismatch_o(rx_prbs_seu)
  );

  assign rx_prbs_next = rx_prbs_take ? rx_prbs_sync : rx_prbs;

  // status decode and word pairing from the pins, so the second word of a pair is
  // written at the edge that samples it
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
      .order_slip_i   (rx_order_slip_next),
      .prbs_i         (rx_prbs_next),
      .seu_i          (fifo_wr_seu || rx_order_slip_seu || rx_prbs_seu),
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
  logic                fifo_writing;
  logic   [LevelW-1:0] fifo_level;
  logic   [LevelW-1:0] fifo_written;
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
      .rd_written_o     (fifo_written),
      .rd_writing_o     (fifo_writing),
      .rd_data_o        (fifo_entry),
      .rd_parity_error_o(fifo_parity_error),
      .rd_seu_o         (fifo_rd_seu)
  );

  // read point
  typedef enum logic [1:0] {
    ReadWait    = 2'd0,
    ReadMeasure = 2'd1,
    ReadAlign   = 2'd2,
    ReadRun     = 2'd3
  } read_state_e;

  typedef struct packed {
    read_state_e           state;
    logic                  after_xing;
    logic [LevelW-1:0]     seen;
    logic [SampleW-1:0]    samples;
    logic [GapW-1:0]       gap;
    logic                  last_phase;
    logic                  early;
    logic                  proven;
    logic [CountdownW-1:0] countdown;
    logic                  read_phase;
    logic                  underflow;
    logic                  kept;
    logic                  point_proven;
    logic                  point_early;
  } read_t;

  localparam read_t ReadReset = '{
      state: ReadWait,
      after_xing: 1'b0,
      seen: '0,
      samples: '0,
      gap: '0,
      last_phase: 1'b0,
      early: 1'b0,
      proven: 1'b0,
      countdown: '0,
      read_phase: 1'b0,
      underflow: 1'b0,
      kept: 1'b0,
      point_proven: 1'b0,
      point_early: 1'b0
  };

  read_t                     read_q;
  read_t                     read_d;
  logic                      read_seu;
  logic                      cycle_phase;
  logic                      increment;
  logic                      slot;
  logic                      level_low;
  logic                      level_high;
  logic                      level_bad;
  logic                      sample_early;
  logic                      sample_proven;
  logic                      sample_last;
  logic                      row_edge;
  logic                      moved;
  logic                      keep_read_point;
  logic     [      LagW-1:0] chosen_lag;
  logic     [CountdownW-1:0] chosen_countdown;
  logic                      word_load;
  rx_stub_t                  word_d;
  rx_stub_t                  word_q;
  rx_stub_t                  data_word;

  // phase 0 is the xing cycle, every other cycle counts as phase 1
  assign cycle_phase = !xing_i;
  assign increment = fifo_written != read_q.seen;
  assign slot = read_q.read_phase ? read_q.after_xing : xing_i;
  assign level_low = fifo_level == '0;
  assign level_bad = fifo_level > LevelW'(FifoDepth);
  assign level_high = fifo_level > LevelW'(LevelMax);

  // The early phase is the crossing phase in which an entry shows when its pointer
  // sample is not late. Increments one cycle apart end on an early sample and three
  // cycles apart start on one. Without such a pair every sample shows the same phase.
  always_comb begin
    sample_early  = read_q.early;
    sample_proven = read_q.proven;
    if (read_q.samples == '0) begin
      sample_early = cycle_phase;
    end else if (!read_q.proven && read_q.gap == GapW'(1)) begin
      sample_early  = cycle_phase;
      sample_proven = 1'b1;
    end else if (!read_q.proven && read_q.gap == GapW'(3)) begin
      sample_early  = read_q.last_phase;
      sample_proven = 1'b1;
    end
  end

  // Only with an early phase of 1 do the reads one and two cycles after it load
  // different rows. A link last seen there that now shows eight entries in one phase
  // goes on sampling, because every sample may have been late, or every one early.
  assign row_edge = read_q.kept && read_q.point_proven && read_q.point_early;
  assign sample_last = (read_q.samples == SampleW'(SamplesLong - 1)) ||
      ((read_q.samples >= SampleW'(Samples - 1)) && (sample_proven || !row_edge));

  // Only a start that saw entries in both phases keeps the read phase, so a link whose
  // edge jitters around a core edge stays in its rows. A proven early phase other than
  // the last one means the receive clock has moved. When the kept phase is the new
  // early phase, the read lies two cycles after it.
  assign moved = read_q.point_proven && (sample_early != read_q.point_early);
  assign keep_read_point = read_q.kept && sample_proven && !moved;
  assign chosen_lag = (keep_read_point && (read_q.read_phase == sample_early)) ? LagW'(2) :
      LagW'(1);

  // the next entry shows two cycles after an early sample and one after a late one
  assign chosen_countdown = CountdownW'(chosen_lag) + ((cycle_phase == sample_early) ?
      CountdownW'(2) : CountdownW'(1));

  // data word of the entry at the read pointer
  always_comb begin
    data_word = RestartWord;
    data_word.present = 1'b1;
    data_word.restart = 1'b0;
    data_word.rx_error     = (fifo_entry.status_first != RxNormal) ||
                             (fifo_entry.status_second != RxNormal);
    data_word.order_error = fifo_entry.order_error;
    data_word.parity_error = fifo_parity_error;
    data_word.stub = fifo_entry.stub;
  end

  always_comb begin
    read_d            = read_q;
    read_d.after_xing = xing_i;
    read_d.seen       = fifo_written;
    read_d.underflow  = 1'b0;
    fifo_pop          = 1'b0;
    fifo_flush        = 1'b0;
    word_load         = 1'b0;
    word_d            = RestartWord;

    // a slip is delivered in one crossing only
    if (read_q.after_xing && word_q.slip) begin
      word_load = 1'b1;
    end

    // An underflow is a slip only if the write side still runs one cycle later,
    // because a stop sampled one cycle late looks like an underflow for that cycle.
    // The aligner takes the word in the cycle after xing, so a slip confirmed there
    // is delivered directly and otherwise held for it.
    if (read_q.underflow && fifo_writing && !read_q.after_xing) begin
      word_load   = 1'b1;
      word_d.slip = 1'b1;
    end

    unique case (read_q.state)
      ReadWait: begin
        if (fifo_ready) begin
          read_d.state   = ReadMeasure;
          read_d.samples = '0;
          read_d.proven  = 1'b0;
        end
      end

      // follow the write pointer and time each new entry
      ReadMeasure: begin
        fifo_pop = !level_low;
        if (read_q.gap != '1) read_d.gap = read_q.gap + GapW'(1);
        if (increment) begin
          read_d.samples    = read_q.samples + SampleW'(1);
          read_d.gap        = GapW'(1);
          read_d.last_phase = cycle_phase;
          read_d.early      = sample_early;
          read_d.proven     = sample_proven;
          if (sample_last) begin
            read_d.state        = ReadAlign;
            read_d.countdown    = chosen_countdown;
            read_d.read_phase   = cycle_phase ^ chosen_countdown[0];
            read_d.kept         = 1'b1;
            read_d.point_proven = sample_proven;
            read_d.point_early  = sample_early;
          end
        end
      end

      // first read of the new entry at the chosen cycle
      ReadAlign: begin
        if (read_q.countdown > CountdownW'(1)) begin
          read_d.countdown = read_q.countdown - CountdownW'(1);
        end else if (slot) begin
          read_d.state = ReadRun;
          if (level_low) begin
            read_d.state     = ReadWait;
            read_d.underflow = 1'b1;
            fifo_flush       = 1'b1;
            word_load        = 1'b1;
          end else begin
            fifo_pop  = 1'b1;
            word_load = 1'b1;
            word_d    = data_word;
          end
        end
      end

      // one entry per crossing; the read point sits a cycle after an early sample,
      // so a late sample still finds the entry
      ReadRun: begin
        if (slot) begin
          word_load = 1'b1;
          if (level_low) begin
            read_d.state     = ReadWait;
            read_d.underflow = 1'b1;
            fifo_flush       = 1'b1;
          end else if (level_high) begin
            read_d.state = ReadWait;
            fifo_flush   = 1'b1;
            word_d.slip  = 1'b1;
          end else begin
            fifo_pop = 1'b1;
            word_d   = data_word;
          end
        end
      end

      default: read_d.state = ReadWait;
    endcase

    // a write side that stopped, or pointers further apart than the depth
    if (fifo_lost || (fifo_open && level_bad)) begin
      read_d.state     = ReadWait;
      read_d.underflow = 1'b0;
      fifo_pop         = 1'b0;
      fifo_flush       = 1'b1;
      word_load        = 1'b1;
      word_d           = RestartWord;
      word_d.slip      = fifo_lost && fifo_overflow && (read_q.state == ReadRun);
    end

    // a restart request flushes at this edge and starts a new choice of read point,
    // because it follows a re-phase
    if (restart_req_i) begin
      read_d            = ReadReset;
      read_d.after_xing = xing_i;
      read_d.seen       = fifo_written;
      fifo_pop          = 1'b0;
      fifo_flush        = 1'b1;
      word_load         = 1'b1;
      word_d            = RestartWord;
    end
  end

  sey_tmr_reg #(
      .Width     ($bits(read_t)),
      .ResetValue(ReadReset)
  ) u_read (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (read_d),
      .q_o       (read_q),
      .mismatch_o(read_seu)
  );

  // delivered word, held until the next read
  logic error_event;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_q <= RestartWord;
    end else if (word_load) begin
      word_q <= word_d;
    end
  end

  always_comb begin
    word_o = word_q;
    if (read_q.underflow && fifo_writing) word_o.slip = 1'b1;
  end

  // in the cycle in which the aligner takes the word
  assign error_event = read_q.after_xing && (!word_o.present || word_o.rx_error ||
                                             word_o.order_error || word_o.parity_error ||
                                             word_o.restart || word_o.slip);

  assign locked_o = fifo_open && word_o.present && !word_o.rx_error;
  assign error_event_o = error_event;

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
      .slip_i         (read_q.after_xing && word_o.slip),
      .counter_clear_i(counter_clear_i),
      .latched_clear_i(latched_clear_i),
      .counter_o      (counter_o),
      .latched_o      (latched_o),
      .seu_o          (rx_seu)
  );

  assign seu_o = read_seu || fifo_rd_seu || rx_seu;

endmodule
