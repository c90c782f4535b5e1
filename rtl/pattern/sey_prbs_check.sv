module sey_prbs_check
  import sey_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    capture_i,
    input  logic                    enable_i,
    // order markers are random in PRBS mode, and a restart or slip delivers no pair
    /* verilator lint_off UNUSEDSIGNAL */
    input  rx_stub_t                word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    error_clear_i,
    input  logic                    lock_loss_clear_i,
    output logic                    locked_o,
    output logic                    error_o,
    output logic                    lock_loss_o,
    output logic     [CounterW-1:0] error_count_o,
    output logic     [CounterW-1:0] lock_loss_count_o,
    output logic                    seu_o
);

  localparam int HistoryW = PrbsOrder;
  localparam int SpanW = StubW + HistoryW;
  localparam int RunW = 4;

  typedef struct packed {
    logic            primed;
    logic            locked;
    logic [RunW-1:0] run;
  } lock_t;

  lock_t                state;
  lock_t                state_d;
  logic                 delivered;
  logic                 clean;
  logic                 errored_pair;
  logic  [HistoryW-1:0] history_q;
  logic  [   SpanW-1:0] window;
  logic  [   StubW-1:0] mismatch;
  logic                 count_error;
  logic                 lose_lock;
  logic  [CounterW-1:0] error_count_q;
  logic  [CounterW-1:0] lock_loss_count_q;

  // Every bit is predicted from received bits only, 31 and 28 places earlier, so the
  // check is one XOR3 per bit with no feedback. Bit 31 of the pair is the oldest.
  assign window = {history_q, word_i.stub};

  for (genvar index = 0; index < StubW; index++) begin : gen_predict
    assign mismatch[index] = window[index] ^ window[index+PrbsOrder] ^ window[index+PrbsTap];
  end

  assign delivered = word_i.present;
  assign clean = delivered && state.primed && !word_i.rx_error && !word_i.parity_error &&
      mismatch == '0;
  assign errored_pair = !clean;

  // lock state: a clean run while unlocked, an errored run while locked
  always_comb begin
    state_d = state;
    if (!enable_i) begin
      state_d = '0;
    end else if (capture_i) begin
      state_d.primed = state.primed | delivered;
      if (!state.locked) begin
        if (errored_pair) begin
          state_d.run = '0;
        end else if (state.run == RunW'(PrbsLockPairs - 1)) begin
          state_d.locked = 1'b1;
          state_d.run    = '0;
        end else begin
          state_d.run = state.run + 1'b1;
        end
      end else begin
        if (!errored_pair) begin
          state_d.run = '0;
        end else if (state.run == RunW'(PrbsLossPairs - 1)) begin
          state_d.locked = 1'b0;
          state_d.run    = '0;
        end else begin
          state_d.run = state.run + 1'b1;
        end
      end
    end
  end

  sey_tmr_reg #(
      .Width($bits(lock_t))
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (state_d),
      .q_o       (state),
      .mismatch_o(seu_o)
  );

  // history of the last delivered pair
  always_ff @(posedge clk_i) begin
    if (capture_i && delivered) begin
      history_q <= word_i.stub[HistoryW-1:0];
    end
  end

  assign count_error = enable_i && capture_i && state.locked && errored_pair;
  assign lose_lock   = count_error && state.run == RunW'(PrbsLossPairs - 1);

  // counters
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      error_count_q     <= '0;
      lock_loss_count_q <= '0;
    end else begin
      if (error_clear_i) begin
        error_count_q <= '0;
      end else if (count_error && error_count_q != '1) begin
        error_count_q <= error_count_q + 1'b1;
      end
      if (lock_loss_clear_i) begin
        lock_loss_count_q <= '0;
      end else if (lose_lock && lock_loss_count_q != '1) begin
        lock_loss_count_q <= lock_loss_count_q + 1'b1;
      end
    end
  end

  // the lock state shows from the cycle after the capture
  assign locked_o          = state.locked;
  assign error_o           = count_error;
  assign lock_loss_o       = lose_lock;
  assign error_count_o     = error_count_q;
  assign lock_loss_count_o = lock_loss_count_q;

endmodule
