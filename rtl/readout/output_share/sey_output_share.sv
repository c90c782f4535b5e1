module sey_output_share
  import sey_pkg::*;
#(
    parameter int Depth = OutFifoDepth,
    parameter int FragmentWords = FragmentMax
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
           sey_cfg_if.unit                                       cfg,
           sey_frag_if.share                                     frag,
           sey_return_if.share                                   ret,
           sey_share_stat_if.share                               stat,
    output logic                   [NumOutputs-1:0][StreamW-1:0] m_axis_tdata_o,
    output logic                   [NumOutputs-1:0]              m_axis_tvalid_o,
    input  logic                   [NumOutputs-1:0]              m_axis_tready_i,
    output logic                   [NumOutputs-1:0]              m_axis_tlast_o,
    output logic                                                 fragment_o,
    output logic                                                 ecc_single_o,
    output logic                                                 ecc_double_o,
    output logic                                                 framing_single_o,
    output logic                                                 framing_double_o,
    output logic                                                 seu_o
);

  localparam int LevelLimit = Depth - FragmentWords;
  localparam int FragmentsW = OutLevelW;
  localparam int SentBase = 0;
  localparam int DroppedBase = NumOutputs;

  if (NumOutputs != 2) begin : gen_outputs_check
    $error("sey_output_share chooses between exactly two outputs, not %0d", NumOutputs);
  end

  if (FragmentWords > Depth) begin : gen_room_check
    $error("sey_output_share has no room for a fragment of %0d words in %0d", FragmentWords, Depth);
  end

  typedef struct packed {
    logic                  active;
    logic [OutputIdxW-1:0] output_index;
  } progress_t;

  typedef struct packed {
    logic [OutCreditsW-1:0] credits;
    logic                   run;
    logic [FragmentsW-1:0]  fragments;
  } held_t;

  logic      [NumOutputs+3:0] seu;

  // fragment in progress and the output chosen last
  progress_t                  progress_q;
  progress_t                  progress_d;
  logic      [OutputIdxW-1:0] chosen_q;
  logic      [OutputIdxW-1:0] chosen_d;

  sey_tmr_reg #(
      .Width($bits(progress_t))
  ) u_progress (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (progress_d),
      .q_o       (progress_q),
      .mismatch_o(seu[0])
  );

  // after a reset output 1 counts as chosen last, so the first tie goes to output 0
  sey_tmr_reg #(
      .Width     (OutputIdxW),
      .ResetValue(OutputIdxW'(1))
  ) u_chosen (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (chosen_d),
      .q_o       (chosen_q),
      .mismatch_o(seu[1])
  );

  // pending flushes
  logic [NumOutputs-1:0] pending_q;
  logic [NumOutputs-1:0] pending_d;

  sey_tmr_reg #(
      .Width(NumOutputs)
  ) u_pending (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (pending_d),
      .q_o       (pending_q),
      .mismatch_o(seu[2])
  );

  // per-output state
  held_t   [NumOutputs-1:0]                held_q;
  held_t   [NumOutputs-1:0]                held_d;
  logic    [NumOutputs-1:0][OutLevelW-1:0] level;
  logic    [NumOutputs-1:0]                eligible;
  logic    [NumOutputs-1:0]                write;
  logic    [NumOutputs-1:0]                flush;
  logic    [NumOutputs-1:0]                writing;
  logic    [NumOutputs-1:0]                accept;
  logic    [NumOutputs-1:0]                accept_last;
  return_e [NumOutputs-1:0]                kind;
  logic    [NumOutputs-1:0]                data_single;
  logic    [NumOutputs-1:0]                data_double;
  logic    [NumOutputs-1:0]                framing_single;
  logic    [NumOutputs-1:0]                framing_double;
  logic    [NumOutputs-1:0]                fifo_seu;

  for (genvar out = 0; out < NumOutputs; out++) begin : gen_output
    sey_tmr_reg #(
        .Width($bits(held_t))
    ) u_held (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (1'b1),
        .d_i       (held_d[out]),
        .q_o       (held_q[out]),
        .mismatch_o(seu[3+out])
    );

    sey_output_fifo #(
        .Depth(Depth)
    ) u_fifo (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .write_i         (write[out]),
        .wdata_i         (frag.data),
        .wlast_i         (frag.last),
        .wkind_i         (frag.kind),
        .flush_i         (flush[out]),
        .level_o         (level[out]),
        .m_axis_tdata_o  (m_axis_tdata_o[out]),
        .m_axis_tvalid_o (m_axis_tvalid_o[out]),
        .m_axis_tready_i (m_axis_tready_i[out]),
        .m_axis_tlast_o  (m_axis_tlast_o[out]),
        .accept_o        (accept[out]),
        .kind_o          (kind[out]),
        .data_single_o   (data_single[out]),
        .data_double_o   (data_double[out]),
        .framing_single_o(framing_single[out]),
        .framing_double_o(framing_double[out]),
        .seu_o           (fifo_seu[out])
    );

    assign eligible[out] = cfg.output_enable[out] && level[out] <= OutLevelW'(LevelLimit) &&
        held_q[out].credits < OutCreditsW'(OutCreditsMax) && !held_q[out].run;
    assign writing[out] = progress_q.active && progress_q.output_index == OutputIdxW'(out);
    assign accept_last[out] = accept[out] && m_axis_tlast_o[out];
  end

  assign seu[NumOutputs+3] = |fifo_seu;
  assign seu_o = |seu;

  // assignment at the first word
  logic                  first;
  logic                  start;
  logic                  take;
  logic [OutputIdxW-1:0] choice;
  logic [OutputIdxW-1:0] target;

  always_comb begin
    if (&eligible) begin
      if (level[0] != level[1]) begin
        choice = OutputIdxW'(level[1] < level[0]);
      end else begin
        choice = ~chosen_q;
      end
    end else begin
      choice = OutputIdxW'(!eligible[0]);
    end
  end

  assign first      = !progress_q.active;
  assign frag.ready = rst_ni && (progress_q.active || |eligible);
  assign take       = frag.valid && frag.ready;
  assign start      = take && first;
  assign target     = first ? choice : progress_q.output_index;

  always_comb begin
    progress_d = progress_q;
    chosen_d   = chosen_q;
    if (take) begin
      progress_d.active = !frag.last;
    end
    if (start) begin
      progress_d.output_index = choice;
      chosen_d = choice;
    end
  end

  for (genvar out = 0; out < NumOutputs; out++) begin : gen_write
    assign write[out] = take && target == OutputIdxW'(out);
  end

  // flushes wait for the fragment being written to their output
  always_comb begin
    for (int out = 0; out < NumOutputs; out++) begin
      flush[out] = pending_q[out] && !cfg.output_enable[out] && !writing[out];
      pending_d[out] = !cfg.output_enable[out] &&
          (cfg.output_flush[out] || (pending_q[out] && !flush[out]));
    end
  end

  // held credits, run entries and fragments, and what returns in this cycle
  logic [NumOutputs-1:0][OutCreditsW-1:0] credits_back;
  logic [NumOutputs-1:0]                  run_back;
  logic [NumOutputs-1:0][ FragmentsW-1:0] fragments_done;
  logic [NumOutputs-1:0][ FragmentsW-1:0] dropped;

  always_comb begin
    for (int out = 0; out < NumOutputs; out++) begin
      logic started;
      logic take_credit;
      logic take_run;
      started = start && choice == OutputIdxW'(out);
      take_credit = started && frag.kind == ReturnCredit;
      take_run = started && frag.kind == ReturnRun;

      credits_back[out] = OutCreditsW'(accept_last[out] && kind[out] == ReturnCredit &&
                                       held_q[out].credits != '0);
      run_back[out] = accept_last[out] && kind[out] == ReturnRun && held_q[out].run;
      fragments_done[out] = FragmentsW'(accept_last[out] && held_q[out].fragments != '0);
      dropped[out] = held_q[out].fragments - fragments_done[out];

      // a flush returns everything the output still holds
      if (flush[out]) begin
        credits_back[out] = held_q[out].credits;
        run_back[out] = held_q[out].run;
      end

      held_d[out].credits = held_q[out].credits - credits_back[out] + OutCreditsW'(take_credit);
      held_d[out].run = (held_q[out].run && !run_back[out]) || take_run;
      held_d[out].fragments = held_q[out].fragments - fragments_done[out] + FragmentsW'(started);
      if (flush[out]) begin
        held_d[out].fragments = FragmentsW'(started);
      end
    end
  end

  always_comb begin
    ret.credits = '0;
    ret.runs    = '0;
    for (int out = 0; out < NumOutputs; out++) begin
      ret.credits += ReturnCreditsW'(credits_back[out]);
      ret.runs += ReturnRunsW'(run_back[out]);
    end
  end

  // fragment and dropped counters, a clear wins over a count
  logic [OutputCounters-1:0][  CounterW-1:0] counter_q;
  logic [OutputCounters-1:0][  CounterW-1:0] counter_d;
  logic [OutputCounters-1:0][    CounterW:0] counter_sum;
  logic [OutputCounters-1:0][FragmentsW-1:0] counter_step;

  always_comb begin
    for (int out = 0; out < NumOutputs; out++) begin
      counter_step[SentBase+out]    = FragmentsW'(accept_last[out]);
      counter_step[DroppedBase+out] = flush[out] ? dropped[out] : '0;
    end
  end

  always_comb begin
    for (int index = 0; index < OutputCounters; index++) begin
      counter_sum[index] = {1'b0, counter_q[index]} + (CounterW + 1)'(counter_step[index]);
      if (stat.counter_clear[index]) begin
        counter_d[index] = '0;
      end else if (counter_sum[index][CounterW]) begin
        counter_d[index] = '1;
      end else begin
        counter_d[index] = counter_sum[index][CounterW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      counter_q <= counter_d;
    end
  end

  // status
  always_comb begin
    for (int out = 0; out < NumOutputs; out++) begin
      stat.level[out]   = level[out];
      stat.credits[out] = held_q[out].credits;
    end
  end

  assign stat.run_held      = {held_q[1].run, held_q[0].run};
  assign stat.receiving     = writing;
  assign stat.flush_pending = pending_q;
  assign stat.counter       = counter_q;

  // event pulses of words accepted at the ports
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fragment_o       <= 1'b0;
      ecc_single_o     <= 1'b0;
      ecc_double_o     <= 1'b0;
      framing_single_o <= 1'b0;
      framing_double_o <= 1'b0;
    end else begin
      fragment_o       <= |accept_last;
      ecc_single_o     <= |(accept & data_single);
      ecc_double_o     <= |(accept & data_double);
      framing_single_o <= |(accept & framing_single);
      framing_double_o <= |(accept & framing_double);
    end
  end

endmodule
