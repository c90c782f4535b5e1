module sey_trigger_matcher
  import sey_pkg::*;
#(
    parameter int Links = NumLinks,
    parameter int MaxWindow = WindowMax,
    parameter int Runs = RunEntries,
    parameter int RingRows = RingDepth
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
           sey_timing_if.readout timing,
           sey_cfg_if.unit       cfg,
           sey_row_if.dst        row,
           sey_ring_if.matcher   ring,
    output logic                 accept_o,
    output logic                 lost_o,
    output logic                 seu_o
);

  // a window is alive from its accept to its last row, K + N crossings
  localparam int Slots = MaxWindow + MatchOffsetK;
  localparam int AgeW = $clog2(Slots);
  localparam int RowAddrW = $clog2(RingRows);
  localparam int WaitW = WindowW;

  typedef struct packed {
    logic l1a;
    logic reset;
  } command_t;

  typedef struct packed {
    logic                valid;
    logic                restart;
    logic [AgeW-1:0]     age;
    logic [WindowW-1:0]  rows;
    logic [RowAddrW-1:0] start;
  } slot_ctrl_t;

  typedef struct packed {
    logic [RestartsW-1:0]  restarts;
    logic [EvtW-1:0]       evt;
    logic [BxW-1:0]        bx;
    logic [NumLinks-1:0]   error_summary;
    logic [NumLinks-1:0]   link_mask;
    logic [StubCountW-1:0] stub_count;
    logic                  stale;
    logic [StubCountW-1:0] trunc_limit;
  } slot_data_t;

  typedef struct packed {
    logic desc_we;
    logic run_take;
    logic credit_take;
  } write_t;

  localparam int SeuW = Slots + 6;

  logic     [      SeuW-1:0] seu;
  logic                      step;

  // command of the crossing
  command_t                  command_q;
  command_t                  command_d;
  logic     [      EvtW-1:0] command_evt_q;
  logic     [ RestartsW-1:0] command_restarts_q;
  logic     [       BxW-1:0] command_bx_q;
  logic     [StubCountW-1:0] command_limit_q;
  logic     [StubCountW-1:0] limit_now;
  logic                      restart_q;
  logic                      restart_d;
  logic                      restart_now;

  assign step = timing.xing;

  always_comb begin
    command_d = command_q;
    if (step) begin
      command_d = '0;
    end
    if (timing.l1a) begin
      command_d.l1a = 1'b1;
    end
    if (timing.ecr || timing.resync) begin
      command_d.reset = 1'b1;
    end
  end

  sey_tmr_reg #(
      .Width($bits(command_t))
  ) u_command (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (command_d),
      .q_o       (command_q),
      .mismatch_o(seu[0])
  );

  // The truncation limit is taken with the accept, in its own crossing. A write that takes effect
  // in the next crossing is already visible at the step that opens the window.
  assign limit_now = (cfg.trunc_limit == '0) ? StubCountW'(1) :
      (cfg.trunc_limit > StubCountW'(TruncMax)) ? StubCountW'(TruncMax) : cfg.trunc_limit;

  always_ff @(posedge clk_i) begin
    if (timing.l1a) begin
      command_evt_q   <= timing.evt;
      command_restarts_q <= timing.restarts;
      command_bx_q    <= timing.bx;
      command_limit_q <= limit_now;
    end
  end

  // the first accept after a reset of the event counter restarts the count
  assign restart_now = restart_q || command_q.reset;

  sey_tmr_reg #(
      .Width(1),
      .ResetValue(1'b1)
  ) u_restart (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (restart_d),
      .q_o       (restart_q),
      .mismatch_o(seu[1])
  );

  // row of the crossing
  logic         row_seen_q;
  logic         row_seen_d;
  aligned_row_t row_q;
  logic         row_stale_q;
  aligned_row_t row_now;
  logic         row_stale_now;

  assign row_seen_d = row.strobe || (row_seen_q && !step);

  sey_tmr_reg #(
      .Width(1)
  ) u_row_seen (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (row_seen_d),
      .q_o       (row_seen_q),
      .mismatch_o(seu[2])
  );

  always_ff @(posedge clk_i) begin
    if (row.strobe) begin
      row_q       <= row.row;
      row_stale_q <= row.stale;
    end
  end

  // A crossing without a row strobe is recorded as errored and stale, so that the window keeps its
  // row count and the fragment is flagged.
  always_comb begin
    row_now = row_q;
    row_stale_now = row_stale_q;
    if (!row_seen_q) begin
      for (int link = 0; link < NumLinks; link++) begin
        row_now[link] = '{status: StatusErrored, stub: '0};
      end
      row_stale_now = 1'b1;
    end
  end

  // row summary
  logic [  NumLinks-1:0] row_errored;
  logic [  NumLinks-1:0] row_masked;
  logic [StubCountW-1:0] row_stubs;

  always_comb begin
    row_errored = '0;
    row_masked  = '0;
    row_stubs   = '0;
    for (int link = 0; link < Links; link++) begin
      row_errored[link] = row_now[link].status == StatusErrored;
      row_masked[link]  = row_now[link].status == StatusMasked;
      if (row_now[link].status == StatusValid || row_now[link].status == StatusErrored) begin
        row_stubs = row_stubs + 1'b1;
      end
    end
  end

  // window slots
  slot_ctrl_t                slot_q          [Slots];
  slot_ctrl_t                slot_d          [Slots];
  slot_data_t                slot_data_q     [Slots];
  slot_data_t                slot_data_d     [Slots];
  slot_ctrl_t                slot_upd        [Slots];
  slot_data_t                slot_data_upd   [Slots];
  logic       [   Slots-1:0] slot_valid;
  logic       [   Slots-1:0] in_window;
  logic       [   Slots-1:0] first_row;
  logic       [   Slots-1:0] closing;
  logic       [   Slots-1:0] free;
  logic       [   Slots-1:0] allocate;
  logic       [    AgeW-1:0] age_now         [Slots];
  logic                      row_hit;
  logic       [RowAddrW-1:0] write_address_q;
  logic       [RowAddrW-1:0] write_address_d;
  logic       [ WindowW-1:0] window_rows;
  logic                      take_credit;
  logic                      start_run;
  logic                      join_run;
  logic                      run_continue;

  assign window_rows = (cfg.window == '0) ? WindowW'(1) :
      (cfg.window > WindowW'(MaxWindow)) ? WindowW'(MaxWindow) : cfg.window;

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot_state
    assign slot_valid[slot] = slot_q[slot].valid;
    assign age_now[slot] = slot_q[slot].age + 1'b1;
    assign in_window[slot] = slot_q[slot].valid && age_now[slot] >= AgeW'(MatchOffsetK);
    assign first_row[slot] = slot_q[slot].valid && age_now[slot] == AgeW'(MatchOffsetK);
    assign closing[slot] = slot_q[slot].valid &&
        (AgeW + 1)'(age_now[slot]) == (AgeW + 1)'(MatchOffsetK) + (AgeW + 1)'(slot_q[slot].rows) -
        (AgeW + 1)'(1);
  end

  assign row_hit = step && |in_window;

  // lowest free slot, counting one that closes in this step
  assign free = ~slot_valid | closing;
  assign allocate = free & ~(free - 1'b1) & {Slots{step && take_credit}};

  // slot update by the row of this step, before any reuse of a closing slot
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_upd[slot] = slot_q[slot];
      slot_data_upd[slot] = slot_data_q[slot];
      if (step && slot_q[slot].valid) begin
        slot_upd[slot].age = age_now[slot];
      end
      if (step && in_window[slot]) begin
        slot_data_upd[slot].error_summary = slot_data_q[slot].error_summary | row_errored;
        slot_data_upd[slot].link_mask = slot_data_q[slot].link_mask | row_masked;
        slot_data_upd[slot].stub_count = slot_data_q[slot].stub_count + row_stubs;
        slot_data_upd[slot].stale = slot_data_q[slot].stale | row_stale_now;
      end
      if (step && first_row[slot]) begin
        slot_upd[slot].start = write_address_q;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_d[slot] = slot_upd[slot];
      slot_data_d[slot] = slot_data_upd[slot];
      if (step && closing[slot]) begin
        slot_d[slot].valid = 1'b0;
      end
      if (allocate[slot]) begin
        slot_d[slot] = '{
            valid: 1'b1,
            restart: restart_now,
            age: '0,
            rows: window_rows,
            start: '0
        };
        slot_data_d[slot] = '{
            restarts: command_restarts_q,
            evt: command_evt_q,
            bx: command_bx_q,
            error_summary: '0,
            link_mask: '0,
            stub_count: '0,
            stale: 1'b0,
            trunc_limit: command_limit_q
        };
      end
    end
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    sey_tmr_reg #(
        .Width($bits(slot_ctrl_t))
    ) u_slot (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (1'b1),
        .d_i       (slot_d[slot]),
        .q_o       (slot_q[slot]),
        .mismatch_o(seu[3+slot])
    );

    always_ff @(posedge clk_i) begin
      slot_data_q[slot] <= slot_data_d[slot];
    end
  end

  // ring write pointer, one row per crossing at most
  assign write_address_d = row_hit ? write_address_q + 1'b1 : write_address_q;

  sey_tmr_reg #(
      .Width(RowAddrW)
  ) u_write_address (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (write_address_d),
      .q_o       (write_address_q),
      .mismatch_o(seu[Slots+3])
  );

  assign ring.row_we   = row_hit && rst_ni;
  assign ring.row_addr = RingAddrW'(write_address_q);
  assign ring.row      = row_now;

  // accept: a credit, or a run of lost events
  // While a run is open every accept joins it, even with a credit free, so that descriptors keep
  // accept order.
  logic                 credit_free;
  logic                 run_write;
  logic [     EvtW-1:0] run_evt;
  logic [RestartsW-1:0] run_restarts;
  logic                 run_restart;
  logic [RunCountW-1:0] run_count;
  logic [  WindowW-1:0] run_rows;
  logic                 run_busy;
  logic [    WaitW-1:0] run_wait;

  assign credit_free = ring.credits_free != '0;
  assign join_run = command_q.l1a && run_continue;
  assign take_credit = command_q.l1a && !run_continue && credit_free;
  assign start_run = command_q.l1a && !run_continue && !credit_free;

  // An accept that joins a run continuing through a reset keeps its count, so the restart mark
  // waits for the next window or run.
  assign restart_d = (step && (take_credit || start_run)) ? 1'b0 : (step ? restart_now : restart_q);
  assign run_wait = WaitW'(MatchOffsetK) + window_rows - 1'b1;

  sey_trigger_matcher_runs #(
      .Runs (Runs),
      .WaitW(WaitW)
  ) u_runs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .step_i         (step),
      .reset_i        (command_q.reset),
      .credit_free_i  (credit_free),
      .runs_free_i    (ring.runs_free),
      .continue_o     (run_continue),
      .join_i         (join_run),
      .start_i        (start_run),
      .evt_i          (command_evt_q),
      .restarts_i     (command_restarts_q),
      .restart_i      (restart_now),
      .wait_i         (run_wait),
      .rows_i         (window_rows),
      .write_o        (run_write),
      .write_evt_o    (run_evt),
      .write_restarts_o(run_restarts),
      .write_restart_o(run_restart),
      .write_count_o  (run_count),
      .write_rows_o   (run_rows),
      .busy_o         (run_busy),
      .seu_o          (seu[Slots+4])
  );

  // descriptor of the closing window or of the due run
  window_desc_t window_desc;
  run_desc_t    run_desc;
  slot_ctrl_t   close_ctrl;
  slot_data_t   close_data;
  desc_t        desc_d;
  desc_t        desc_q;
  write_t       write_d;
  write_t       write_q;

  always_comb begin
    close_ctrl = '0;
    close_data = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (closing[slot]) begin
        close_ctrl = close_ctrl | slot_upd[slot];
        close_data = close_data | slot_data_upd[slot];
      end
    end
  end

  always_comb begin
    window_desc = '{
        bx: close_data.bx,
        start: RingAddrW'(close_ctrl.start),
        rows: close_ctrl.rows,
        error_summary: close_data.error_summary,
        link_mask: close_data.link_mask,
        stub_count: close_data.stub_count,
        stale: close_data.stale,
        trunc_limit: close_data.trunc_limit
    };
    run_desc = '{rows: run_rows, count: run_count};
    desc_d = '{
        is_run: 1'b0,
        evt_restart: close_ctrl.restart,
        restarts: close_data.restarts,
        evt: close_data.evt,
        body: window_desc
    };
    if (run_write) begin
      desc_d = '{
          is_run: 1'b1,
          evt_restart: run_restart,
          restarts: run_restarts,
          evt: run_evt,
          body: WindowDescW'(run_desc)
      };
    end
  end

  always_comb begin
    write_d = '0;
    write_d.desc_we = run_write || (step && |closing);
    write_d.run_take = run_write;
    write_d.credit_take = step && take_credit;
  end

  sey_tmr_reg #(
      .Width($bits(write_t))
  ) u_write (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (write_d),
      .q_o       (write_q),
      .mismatch_o(seu[Slots+5])
  );

  always_ff @(posedge clk_i) begin
    if (write_d.desc_we) begin
      desc_q <= desc_d;
    end
  end

  assign ring.desc_we     = write_q.desc_we && rst_ni;
  assign ring.desc        = desc_q;
  assign ring.run_take    = write_q.run_take && rst_ni;
  assign ring.credit_take = write_q.credit_take && rst_ni;

  // shadow configuration may only change while nothing is open or pending
  assign timing.quiet     = !(|slot_valid) && !run_busy && !command_q.l1a && !timing.l1a;

  // monitor pulses
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accept_o <= 1'b0;
      lost_o   <= 1'b0;
      seu_o    <= 1'b0;
    end else begin
      accept_o <= step && command_q.l1a;
      lost_o   <= step && (join_run || start_run);
      seu_o    <= |seu;
    end
  end

endmodule
