module sey_trigger_matcher_runs
  import sey_pkg::*;
#(
    parameter int Runs  = RunEntries,
    parameter int WaitW = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 step_i,
    input  logic                 reset_i,
    input  logic                 credit_free_i,
    input  logic [          2:0] runs_free_i,
    output logic                 continue_o,
    input  logic                 join_i,
    input  logic                 start_i,
    input  logic [     EvtW-1:0] evt_i,
    input  logic [RestartsW-1:0] restarts_i,
    input  logic                 restart_i,
    input  logic [    WaitW-1:0] wait_i,
    input  logic [  WindowW-1:0] rows_i,
    output logic                 write_o,
    output logic [     EvtW-1:0] write_evt_o,
    output logic [RestartsW-1:0] write_restarts_o,
    output logic                 write_restart_o,
    output logic [RunCountW-1:0] write_count_o,
    output logic [  WindowW-1:0] write_rows_o,
    output logic                 busy_o,
    output logic                 seu_o
);

  localparam int FillW = $clog2(Runs + 1);

  // wait counts the crossings left until the would-be close of the first event
  typedef struct packed {
    logic                 active;
    logic                 restart;
    logic [WaitW-1:0]     wait_left;
    logic [WindowW-1:0]   rows;
    logic [RunCountW-1:0] count;
  } run_t;

  typedef struct packed {
    logic                 restart;
    logic [WaitW-1:0]     wait_left;
    logic [WindowW-1:0]   rows;
    logic [RunCountW-1:0] count;
  } ended_t;

  run_t               run_q;
  run_t               run_d;
  logic   [ EvtW-1:0] run_evt_q;
  logic   [RestartsW-1:0] run_restarts_q;
  ended_t             ended_q    [Runs];
  ended_t             ended_d    [Runs];
  logic   [ EvtW-1:0] ended_evt_q[Runs];
  logic   [ EvtW-1:0] ended_evt_d[Runs];
  logic   [RestartsW-1:0] ended_restarts_q[Runs];
  logic   [RestartsW-1:0] ended_restarts_d[Runs];
  logic   [FillW-1:0] fill_q;
  logic   [FillW-1:0] fill_d;
  logic   [ Runs+1:0] seu;

  logic   [WaitW-1:0] run_wait;
  logic   [WaitW-1:0] ended_wait [Runs];
  logic               head_due;
  logic               end_reset;
  logic               end_credit;
  logic               count_full;
  logic               end_full;
  logic               run_end;
  logic               end_direct;
  logic               push;
  logic   [  FillW:0] runs_free;

  function automatic logic [WaitW-1:0] count_down(logic [WaitW-1:0] value);
    return (value == '0) ? '0 : value - 1'b1;
  endfunction

  // crossings left in this step
  assign run_wait = count_down(run_q.wait_left);
  for (genvar entry = 0; entry < Runs; entry++) begin : gen_wait
    assign ended_wait[entry] = count_down(ended_q[entry].wait_left);
  end

  // An ended run waiting to be written still owns a run entry. The credit condition is a level, so
  // a credit freed while only one entry was free ends the run once a second entry returns.
  assign runs_free = (FillW + 1)'(runs_free_i);
  assign head_due = fill_q != '0 && ended_wait[0] == '0;
  assign end_reset = run_q.active && reset_i && runs_free > (FillW + 1)'(fill_q);
  assign end_credit = run_q.active && !reset_i && credit_free_i &&
      runs_free >= (FillW + 1)'(fill_q) + (FillW + 1)'(2);

  // A run whose count is all ones ends as at a reset, so the count never wraps to a run of zero.
  // Without a free entry it stays open and further accepts are not counted.
  assign count_full = run_q.count == '1;
  assign end_full = run_q.active && count_full && runs_free > (FillW + 1)'(fill_q);
  assign run_end = step_i && (end_reset || end_credit || end_full);
  assign end_direct = run_end && run_wait == '0;
  assign push = run_end && !end_direct;
  assign continue_o = run_q.active && !(end_reset || end_credit || end_full);

  // active run
  always_comb begin
    run_d = run_q;
    if (step_i) begin
      run_d.wait_left = run_wait;
      if (run_end) begin
        run_d.active = 1'b0;
      end
      if (join_i && !count_full) begin
        run_d.count = run_q.count + 1'b1;
      end else if (start_i) begin
        run_d.active = 1'b1;
        run_d.restart = restart_i;
        run_d.wait_left = wait_i;
        run_d.rows = rows_i;
        run_d.count = RunCountW'(1);
      end
    end
  end

  sey_tmr_reg #(
      .Width($bits(run_t))
  ) u_run (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (run_d),
      .q_o       (run_q),
      .mismatch_o(seu[Runs])
  );

  always_ff @(posedge clk_i) begin
    if (step_i && start_i) begin
      run_evt_q <= evt_i;
      run_restarts_q <= restarts_i;
    end
  end

  // ended runs in order, head in entry 0
  always_comb begin
    for (int entry = 0; entry < Runs; entry++) begin
      ended_d[entry] = ended_q[entry];
      ended_evt_d[entry] = ended_evt_q[entry];
      ended_restarts_d[entry] = ended_restarts_q[entry];
    end
    fill_d = fill_q;
    if (step_i) begin
      for (int entry = 0; entry < Runs; entry++) begin
        ended_d[entry].wait_left = ended_wait[entry];
      end
      if (head_due) begin
        for (int entry = 0; entry < Runs - 1; entry++) begin
          ended_d[entry] = ended_d[entry+1];
          ended_evt_d[entry] = ended_evt_q[entry+1];
          ended_restarts_d[entry] = ended_restarts_q[entry+1];
        end
        fill_d = fill_q - 1'b1;
      end
      if (push) begin
        for (int entry = 0; entry < Runs; entry++) begin
          if (FillW'(entry) == fill_d) begin
            ended_d[entry] = '{
                restart: run_q.restart,
                wait_left: run_wait,
                rows: run_q.rows,
                count: run_q.count
            };
            ended_evt_d[entry] = run_evt_q;
            ended_restarts_d[entry] = run_restarts_q;
          end
        end
        fill_d = fill_d + 1'b1;
      end
    end
  end

  for (genvar entry = 0; entry < Runs; entry++) begin : gen_ended
    sey_tmr_reg #(
        .Width($bits(ended_t))
    ) u_ended (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (1'b1),
        .d_i       (ended_d[entry]),
        .q_o       (ended_q[entry]),
        .mismatch_o(seu[entry])
    );

    always_ff @(posedge clk_i) begin
      ended_evt_q[entry] <= ended_evt_d[entry];
      ended_restarts_q[entry] <= ended_restarts_d[entry];
    end
  end

  sey_tmr_reg #(
      .Width(FillW)
  ) u_fill (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (fill_d),
      .q_o       (fill_q),
      .mismatch_o(seu[Runs+1])
  );

  // run descriptor written in this step
  always_comb begin
    write_o = 1'b0;
    write_evt_o = run_evt_q;
    write_restarts_o = run_restarts_q;
    write_restart_o = run_q.restart;
    write_count_o = run_q.count;
    write_rows_o = run_q.rows;
    if (step_i && head_due) begin
      write_o = 1'b1;
      write_evt_o = ended_evt_q[0];
      write_restarts_o = ended_restarts_q[0];
      write_restart_o = ended_q[0].restart;
      write_count_o = ended_q[0].count;
      write_rows_o = ended_q[0].rows;
    end else if (end_direct) begin
      write_o = 1'b1;
    end
  end

  assign busy_o = run_q.active || fill_q != '0;
  assign seu_o  = |seu;

endmodule
