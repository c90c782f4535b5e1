module sey_matcher_formal
  import sey_pkg::*;
#(
    parameter int Credits = 4,
    parameter int Runs = 2,
    parameter int MaxWindow = 2,
    parameter int Track = 8,
    parameter int CoverMask = -1
) (
    input logic                      clk_i,
    input logic                      l1a_in,
    input logic                      ecr_in,
    input logic                      resync_in,
    input logic [ReturnCreditsW-1:0] credits_back_in,
    input logic [   ReturnRunsW-1:0] runs_back_in,
    input logic [       WindowW-1:0] window_seed
);

  localparam int Links = 2;
  localparam int RingRows = 16;
  localparam int TrackW = $clog2(Track);
  localparam int CountW = 8;
  localparam int Slots = MaxWindow + MatchOffsetK;
  localparam int Groups = Slots + Runs + 3;
  localparam int RunGroup = Slots;
  localparam int EndedGroup = Slots + 1;
  localparam int DescGroup = Slots + Runs + 1;
  localparam int CommandGroup = Slots + Runs + 2;

  typedef logic [CountW-1:0] count_t;

  // the history is indexed by the low bits of the accept count
  if (Track != 1 << TrackW) begin : gen_track_check
    $error("Track must be a power of two");
  end

  sey_timing_if timing ();
  sey_cfg_if cfg ();
  sey_row_if latency_row ();
  sey_ring_if ring ();

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  logic [WindowW-1:0] window_in;

  always_ff @(posedge clk_i) begin
    if (!rst_n) window_in <= window_seed;
  end

  // crossings of two cycles, commands in the second
  logic                 phase_q;
  logic [     EvtW-1:0] evt_q;
  logic [     EvtW-1:0] evt_now;
  logic [RestartsW-1:0] restarts_q;
  logic [RestartsW-1:0] restarts_now;
  logic                 reset_command;
  logic                 accept;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      phase_q <= 1'b1;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign reset_command = rst_n && !phase_q && (ecr_in || resync_in);
  assign accept = rst_n && !phase_q && l1a_in;
  assign evt_now = reset_command ? '0 : evt_q;
  assign restarts_now = restarts_q + RestartsW'(reset_command);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      evt_q <= '0;
      restarts_q <= '0;
    end else if (!phase_q) begin
      evt_q <= evt_now + EvtW'(accept);
      restarts_q <= restarts_now;
    end
  end

  assign timing.xing = rst_n && phase_q;
  assign timing.phase = !phase_q;
  assign timing.l1a = accept;
  assign timing.ecr = rst_n && !phase_q && ecr_in;
  assign timing.resync = rst_n && !phase_q && resync_in;
  assign timing.evt = evt_now;
  assign timing.restarts = restarts_now;
  assign timing.bx = '0;
  assign timing.bc0 = 1'b0;
  assign timing.bcr = 1'b0;
  assign timing.test_pulse = 1'b0;
  assign timing.rephase = 1'b0;
  assign timing.apply_shadow = 1'b0;

  // the row contents play no part in the descriptor order
  assign latency_row.row = '0;
  assign latency_row.stale = 1'b0;
  assign latency_row.strobe = rst_n && !phase_q;

  assign cfg.window = window_in;
  assign cfg.trunc_limit = '0;

  // The event buffer is replaced by its credit and run-entry accounting, which ebuf_prove.sby
  // proves unbounded. Held credits and run entries can come back in any cycle, several at once,
  // which allows more than the buffer does.
  count_t       credits_held_q;
  logic   [2:0] runs_held_q;
  count_t       credit_back;
  logic   [2:0] run_back;

  assign credit_back = count_t'(credits_back_in) <= credits_held_q ? count_t'(credits_back_in) :
      credits_held_q;
  assign run_back = 3'(runs_back_in) <= runs_held_q ? 3'(runs_back_in) : runs_held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      credits_held_q <= '0;
      runs_held_q <= '0;
    end else begin
      credits_held_q <= credits_held_q + count_t'(ring.credit_take) - credit_back;
      runs_held_q <= runs_held_q + 3'(ring.run_take) - run_back;
    end
  end

  assign ring.credits_free = 7'(Credits) - 7'(credits_held_q);
  assign ring.runs_free = 3'(Runs) - runs_held_q;
  assign ring.in_use = 7'(credits_held_q) + 7'(runs_held_q);

  logic accept_pulse;
  logic lost_pulse;
  logic matcher_seu;

  sey_trigger_matcher #(
      .Links    (Links),
      .MaxWindow(MaxWindow),
      .Runs     (Runs),
      .RingRows (RingRows)
  ) u_matcher (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .timing  (timing),
      .cfg     (cfg),
      .row     (latency_row),
      .ring    (ring),
      .accept_o(accept_pulse),
      .lost_o  (lost_pulse),
      .seu_o   (matcher_seu)
  );

  // every accept in order: its event counter, restart count and restart mark
  logic   [     EvtW-1:0] acc_evt     [Track];
  logic   [RestartsW-1:0] acc_restarts[Track];
  logic                   acc_restart [Track];
  count_t                 accepts_q;
  logic                   restart_q;
  logic                   restart_now;

  assign restart_now = restart_q || reset_command;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      accepts_q <= '0;
      restart_q <= 1'b1;
    end else if (!phase_q) begin
      restart_q <= accept ? 1'b0 : restart_now;
      if (accept) begin
        acc_evt[accepts_q[TrackW-1:0]] <= evt_now;
        acc_restarts[accepts_q[TrackW-1:0]] <= restarts_now;
        acc_restart[accepts_q[TrackW-1:0]] <= restart_now;
        accepts_q <= accepts_q + 1'b1;
      end
    end
  end

  // descriptors as written, with the mark carried past a run
  logic                         desc_write;
  window_desc_t                 written_window;
  run_desc_t                    written_run;
  logic         [RunCountW-1:0] written_length;
  logic         [  WindowW-1:0] written_rows;
  logic         [  WindowW-1:0] rows_want;
  count_t                       written_q;
  count_t                       outstanding;
  logic         [    Track-1:0] written_marks;
  logic                         written_carry_q;
  logic                         written_carry;
  logic                         written_mark;

  assign desc_write = rst_n && ring.desc_we;
  assign written_window = window_desc_t'(ring.desc.body);
  assign written_run = run_desc_t'(ring.desc.body[RunDescW-1:0]);
  assign written_length = ring.desc.is_run ? written_run.count : RunCountW'(1);
  assign written_rows = ring.desc.is_run ? written_run.rows : written_window.rows;
  assign rows_want = (window_in == '0) ? WindowW'(1) :
      (window_in > WindowW'(MaxWindow)) ? WindowW'(MaxWindow) : window_in;
  assign outstanding = accepts_q - written_q;

  always_comb begin
    for (int index = 0; index < Track; index++) begin
      written_marks[index] = acc_restart[index] &&
          TrackW'(index) - written_q[TrackW-1:0] != '0 &&
          RunCountW'(TrackW'(TrackW'(index) - written_q[TrackW-1:0])) < written_length;
    end
  end

  assign written_carry = |written_marks;
  assign written_mark  = acc_restart[written_q[TrackW-1:0]] || written_carry_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      written_q <= '0;
      written_carry_q <= 1'b0;
    end else if (desc_write) begin
      written_q <= written_q + count_t'(written_length);
      written_carry_q <= written_carry;
    end
  end

  // The outstanding accepts stay within what the harness tracks. Every count is kept modulo its
  // width, so the number of accepts is not limited.
  always_comb begin
    assume (!rst_n || outstanding < count_t'(Track - 1));
  end

  // descriptors in accept order with the event counter and restart mark of their first accept
  always @(posedge clk_i) begin
    if (rst_n && desc_write) begin
      assert (accepts_q != written_q);
      assert (written_length != '0);
      assert (written_length <= RunCountW'(outstanding));
      assert (ring.desc.evt == acc_evt[written_q[TrackW-1:0]]);
      assert (ring.desc.restarts == acc_restarts[written_q[TrackW-1:0]]);
      assert (ring.desc.evt_restart == written_mark);
      assert (written_rows == rows_want);
    end
  end

  // the rules the event buffer proof assumes of the matcher
  count_t owed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + count_t'(ring.credit_take) - count_t'(desc_write && !ring.desc.is_run);
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      assert (!ring.row_we || phase_q);
      assert (!ring.desc_we || !phase_q);
      assert (!ring.credit_take || (!phase_q && ring.credits_free != '0));
      assert (!(ring.desc_we && !ring.desc.is_run) || owed_q != '0);
      assert (ring.run_take == (ring.desc_we && ring.desc.is_run));
      assert (!ring.run_take || ring.runs_free != '0);
    end
  end

  // Ghost state for induction: the first accept of every window slot, run and ended run, and the
  // restart marks of the accepts that joined a run after its first.
  logic   step;
  count_t newest;
  count_t slot_first_q [Slots];
  count_t run_first_q;
  logic   joins_q;
  count_t ended_first_q[ Runs];
  logic   ended_joins_q[ Runs];
  count_t ended_first_d[ Runs];
  logic   ended_joins_d[ Runs];
  logic   desc_joins_q;
  logic   accept_q;

  assign step   = rst_n && phase_q;
  assign newest = accepts_q - 1'b1;

  always_comb begin
    for (int entry = 0; entry < Runs; entry++) begin
      ended_first_d[entry] = ended_first_q[entry];
      ended_joins_d[entry] = ended_joins_q[entry];
    end
    if (u_matcher.u_runs.head_due) begin
      for (int entry = 0; entry < Runs - 1; entry++) begin
        ended_first_d[entry] = ended_first_q[entry+1];
        ended_joins_d[entry] = ended_joins_q[entry+1];
      end
    end
    if (u_matcher.u_runs.push) begin
      for (int entry = 0; entry < Runs; entry++) begin
        if (entry == int'(u_matcher.u_runs.fill_q) - int'(u_matcher.u_runs.head_due)) begin
          ended_first_d[entry] = run_first_q;
          ended_joins_d[entry] = joins_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      joins_q  <= 1'b0;
      accept_q <= 1'b0;
    end else begin
      accept_q <= accept;
      if (step) begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (u_matcher.allocate[slot]) slot_first_q[slot] <= newest;
        end
        if (u_matcher.start_run) run_first_q <= newest;
        if (u_matcher.take_credit || u_matcher.start_run) begin
          joins_q <= 1'b0;
        end else if (u_matcher.join_run) begin
          joins_q <= joins_q || acc_restart[newest[TrackW-1:0]];
        end
        for (int entry = 0; entry < Runs; entry++) begin
          ended_first_q[entry] <= ended_first_d[entry];
          ended_joins_q[entry] <= ended_joins_d[entry];
        end
        if (u_matcher.u_runs.head_due) begin
          desc_joins_q <= ended_joins_q[0];
        end else if (u_matcher.u_runs.end_direct) begin
          desc_joins_q <= joins_q;
        end else begin
          desc_joins_q <= 1'b0;
        end
      end
    end
  end

  // every open window, run, ended run, written descriptor and accept not yet stepped as a group:
  // its first accept as an offset from the oldest not yet written, its length, its age in steps
  // plus one, and the fields it will write
  logic         [   Groups-1:0] group_valid;
  count_t                       group_offset  [Groups];
  count_t                       group_length  [Groups];
  count_t                       group_key     [Groups];
  logic         [     EvtW-1:0] group_evt     [Groups];
  logic         [RestartsW-1:0] group_restarts[Groups];
  logic                         group_mark    [Groups];
  logic                         group_joins   [Groups];
  logic         [  WindowW-1:0] group_rows    [Groups];
  logic         [   Groups-1:0] group_is_run;
  count_t                       wait_full;
  run_desc_t                    desc_run;
  window_desc_t                 desc_window;
  logic         [RunCountW-1:0] desc_length;

  assign wait_full = count_t'(MatchOffsetK) + count_t'(rows_want) - 1'b1;
  assign desc_run = run_desc_t'(u_matcher.desc_q.body[RunDescW-1:0]);
  assign desc_window = window_desc_t'(u_matcher.desc_q.body);
  assign desc_length = u_matcher.desc_q.is_run ? desc_run.count : RunCountW'(1);

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      group_valid[slot]  = u_matcher.slot_q[slot].valid;
      group_offset[slot] = slot_first_q[slot] - written_q;
      group_length[slot] = count_t'(1);
      group_key[slot]    = count_t'(u_matcher.slot_q[slot].age) + 1'b1;
      group_evt[slot]    = u_matcher.slot_data_q[slot].evt;
      group_restarts[slot] = u_matcher.slot_data_q[slot].restarts;
      group_mark[slot]   = u_matcher.slot_q[slot].restart;
      group_joins[slot]  = 1'b0;
      group_rows[slot]   = u_matcher.slot_q[slot].rows;
      group_is_run[slot] = 1'b0;
    end

    group_valid[RunGroup]  = u_matcher.u_runs.run_q.active;
    group_offset[RunGroup] = run_first_q - written_q;
    group_length[RunGroup] = count_t'(u_matcher.u_runs.run_q.count);
    group_key[RunGroup]    = wait_full + 1'b1 - count_t'(u_matcher.u_runs.run_q.wait_left);
    group_evt[RunGroup]    = u_matcher.u_runs.run_evt_q;
    group_restarts[RunGroup] = u_matcher.u_runs.run_restarts_q;
    group_mark[RunGroup]   = u_matcher.u_runs.run_q.restart;
    group_joins[RunGroup]  = joins_q;
    group_rows[RunGroup]   = u_matcher.u_runs.run_q.rows;
    group_is_run[RunGroup] = 1'b1;

    for (int entry = 0; entry < Runs; entry++) begin
      group_valid[EndedGroup+entry] = entry < int'(u_matcher.u_runs.fill_q);
      group_offset[EndedGroup+entry] = ended_first_q[entry] - written_q;
      group_length[EndedGroup+entry] = count_t'(u_matcher.u_runs.ended_q[entry].count);
      group_key[EndedGroup+entry] = wait_full + 1'b1 -
          count_t'(u_matcher.u_runs.ended_q[entry].wait_left);
      group_evt[EndedGroup+entry] = u_matcher.u_runs.ended_evt_q[entry];
      group_restarts[EndedGroup+entry] = u_matcher.u_runs.ended_restarts_q[entry];
      group_mark[EndedGroup+entry] = u_matcher.u_runs.ended_q[entry].restart;
      group_joins[EndedGroup+entry] = ended_joins_q[entry];
      group_rows[EndedGroup+entry] = u_matcher.u_runs.ended_q[entry].rows;
      group_is_run[EndedGroup+entry] = 1'b1;
    end

    group_valid[DescGroup]  = u_matcher.write_q.desc_we;
    group_offset[DescGroup] = '0;
    group_length[DescGroup] = count_t'(desc_length);
    group_key[DescGroup]    = '1;
    group_evt[DescGroup]    = u_matcher.desc_q.evt;
    group_restarts[DescGroup] = u_matcher.desc_q.restarts;
    group_mark[DescGroup]   = u_matcher.desc_q.evt_restart;
    group_joins[DescGroup]  = desc_joins_q;
    group_rows[DescGroup] = u_matcher.desc_q.is_run ? desc_run.rows : desc_window.rows;
    group_is_run[DescGroup] = u_matcher.desc_q.is_run;

    // an accept waiting for its step takes the mark the matcher holds now
    group_valid[CommandGroup]  = u_matcher.command_q.l1a;
    group_offset[CommandGroup] = outstanding - 1'b1;
    group_length[CommandGroup] = count_t'(1);
    group_key[CommandGroup]    = '0;
    group_evt[CommandGroup]    = u_matcher.command_evt_q;
    group_restarts[CommandGroup] = u_matcher.command_restarts_q;
    group_mark[CommandGroup]   = u_matcher.restart_now;
    group_joins[CommandGroup]  = 1'b0;
    group_rows[CommandGroup]   = rows_want;
    group_is_run[CommandGroup] = 1'b0;
  end

  // the accepts before each group, the restart marks of the joins of the group ending at each
  // group, and those of the joins inside each group
  count_t             group_before  [Groups];
  count_t             group_total;
  logic               joins_before  [Groups];
  logic               joins_decided;
  count_t             decided_count;
  logic   [Track-1:0] join_marks    [Groups];
  logic               group_joined  [Groups];

  assign decided_count = outstanding - count_t'(u_matcher.command_q.l1a);

  always_comb begin
    group_total   = '0;
    joins_decided = decided_count == '0 && written_carry_q;
    for (int group = 0; group < Groups; group++) begin
      group_before[group] = '0;
      joins_before[group] = group_offset[group] == '0 && written_carry_q;
      if (group_valid[group]) group_total = group_total + group_length[group];
      if (group_valid[group] && group != CommandGroup &&
          group_offset[group] + group_length[group] == decided_count && group_joins[group]) begin
        joins_decided = 1'b1;
      end
      for (int other = 0; other < Groups; other++) begin
        if (group_valid[other] && group_key[other] > group_key[group]) begin
          group_before[group] = group_before[group] + group_length[other];
        end
        if (group_valid[other] && other != CommandGroup &&
            group_offset[other] + group_length[other] == group_offset[group] &&
            group_joins[other]) begin
          joins_before[group] = 1'b1;
        end
      end
      for (int index = 0; index < Track; index++) begin
        join_marks[group][index] = index != 0 && count_t'(index) < group_length[group] &&
            acc_restart[TrackW'(written_q + group_offset[group] + count_t'(index))];
      end
      group_joined[group] = |join_marks[group];
    end
  end

  localparam int Invariants = 18;

  logic [Invariants-1:0] invariant;
  logic [    Groups-1:0] group_invariant;

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      group_invariant[group] = !group_valid[group] || (
          group_length[group] != '0 &&
          group_before[group] == group_offset[group] &&
          group_evt[group] == acc_evt[TrackW'(written_q + group_offset[group])] &&
          group_restarts[group] == acc_restarts[TrackW'(written_q + group_offset[group])] &&
          group_mark[group] == (acc_restart[TrackW'(written_q + group_offset[group])] ||
              joins_before[group]) &&
          group_joins[group] == (group_is_run[group] && group_joined[group]) &&
          group_rows[group] == rows_want);
      for (int other = 0; other < group; other++) begin
        if (group_valid[group] && group_valid[other] && group_key[group] == group_key[other]) begin
          group_invariant[group] = 1'b0;
        end
      end
    end
  end

  // phases of the matcher registers
  assign invariant[0] = u_matcher.command_q.l1a == (phase_q && accept_q);
  assign invariant[1] = !u_matcher.command_q.reset || phase_q;
  assign invariant[2] = !(u_matcher.write_q.desc_we || u_matcher.write_q.credit_take) || !phase_q;
  assign invariant[3] = u_matcher.write_q.run_take ==
      (u_matcher.write_q.desc_we && u_matcher.desc_q.is_run);

  // every outstanding accept in exactly one group
  assign invariant[4] = &group_invariant;
  assign invariant[5] = group_total == outstanding;

  // ages within the life of a window, and ended runs in age order
  assign invariant[6] = int'(u_matcher.u_runs.fill_q) <= Runs;
  assign invariant[7] = !u_matcher.u_runs.run_q.active ||
      (count_t'(u_matcher.u_runs.run_q.wait_left) <= wait_full &&
       u_matcher.u_runs.run_q.count < RunCountW'(Track));
  always_comb begin
    invariant[8] = 1'b1;
    for (int slot = 0; slot < Slots; slot++) begin
      if (u_matcher.slot_q[slot].valid && count_t'(u_matcher.slot_q[slot].age) >= wait_full) begin
        invariant[8] = 1'b0;
      end
    end
    invariant[9] = 1'b1;
    for (int entry = 0; entry < Runs; entry++) begin
      if (group_valid[EndedGroup+entry] && (u_matcher.u_runs.ended_q[entry].wait_left == '0 ||
          count_t'(u_matcher.u_runs.ended_q[entry].wait_left) >= wait_full ||
          u_matcher.u_runs.ended_q[entry].count >= RunCountW'(Track))) begin
        invariant[9] = 1'b0;
      end
      if (entry > 0 && group_valid[EndedGroup+entry] &&
          group_key[EndedGroup+entry] >= group_key[EndedGroup+entry-1]) begin
        invariant[9] = 1'b0;
      end
    end
  end
  assign invariant[10] = !u_matcher.write_q.desc_we || desc_length < RunCountW'(Track);

  // every decided accept after the first of an open run has joined it
  assign invariant[17] = !group_valid[RunGroup] ||
      group_offset[RunGroup] + group_length[RunGroup] == decided_count;

  // the restart mark the matcher holds, against the commands since the last accept
  assign invariant[11] = joins_q == joins_decided;
  assign invariant[12] = u_matcher.command_q.l1a || u_matcher.restart_now == (joins_q || restart_q);

  // credits and run entries
  assign invariant[13] = credits_held_q <= count_t'(Credits) && runs_held_q <= 3'(Runs);
  assign invariant[14] = 3'(u_matcher.u_runs.fill_q) + 3'(u_matcher.write_q.run_take) <=
      ring.runs_free;
  assign invariant[15] = !u_matcher.write_q.credit_take || ring.credits_free != '0;
  always_comb begin
    count_t windows;
    windows = count_t'(u_matcher.write_q.desc_we && !u_matcher.desc_q.is_run);
    for (int slot = 0; slot < Slots; slot++) begin
      windows = windows + count_t'(u_matcher.slot_q[slot].valid);
    end
    invariant[16] = owed_q + count_t'(u_matcher.write_q.credit_take) == windows;
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      for (int index = 0; index < Invariants; index++) begin
        assert (invariant[index]);
      end
    end
  end

  // reachability
  localparam int Reaches = 5;

  logic [Reaches-1:0] reach;

  assign reach[0] = desc_write && ring.desc.is_run && written_run.count > RunCountW'(1);
  assign reach[1] = desc_write && ring.desc.is_run && written_carry;
  assign reach[2] = desc_write && !ring.desc.is_run && written_carry_q;
  assign reach[3] = desc_write && int'(u_matcher.u_runs.fill_q) == Runs;
  assign reach[4] = desc_write && !ring.desc.is_run && outstanding > count_t'(2) &&
      u_matcher.u_runs.run_q.active;

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (CoverMask[0]) cover (reach[0]);
      if (CoverMask[1]) cover (reach[1]);
      if (CoverMask[2]) cover (reach[2]);
      if (CoverMask[3]) cover (reach[3]);
      if (CoverMask[4]) cover (reach[4]);
    end
  end

`ifdef VERILATOR
  // the same properties as concurrent assertions, for simulation
  tracked_accepts :
  assume property (@(posedge clk_i) disable iff (!rst_n) outstanding < count_t'(Track - 1));

  written_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_write |-> accepts_q != written_q);
  written_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_write |-> written_length != '0);
  written_within_accepts :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_write |-> written_length <= RunCountW'(outstanding));
  written_evt :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_write |-> ring.desc.evt == acc_evt[written_q[TrackW-1:0]]);
  written_restarts :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_write |-> ring.desc.restarts == acc_restarts[written_q[TrackW-1:0]]);
  written_restart :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_write |-> ring.desc.evt_restart == written_mark);
  written_rows_match :
  assert property (@(posedge clk_i) disable iff (!rst_n) desc_write |-> written_rows == rows_want);

  rows_in_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_n) ring.row_we |-> phase_q);
  desc_between_crossings :
  assert property (@(posedge clk_i) disable iff (!rst_n) ring.desc_we |-> !phase_q);
  credit_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ring.credit_take |-> !phase_q && ring.credits_free != '0);
  window_for_credit :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ring.desc_we && !ring.desc.is_run |-> owed_q != '0);
  run_entry_with_desc :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ring.run_take == (ring.desc_we && ring.desc.is_run));
  run_entry_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_n) ring.run_take |-> ring.runs_free != '0);

  for (genvar index = 0; index < Invariants; index++) begin : gen_invariant
    matcher_state :
    assert property (@(posedge clk_i) disable iff (!rst_n) invariant[index]);
  end

  for (genvar index = 0; index < Reaches; index++) begin : gen_reach
    if (CoverMask[index]) begin : gen_cover
      cover property (@(posedge clk_i) disable iff (!rst_n) reach[index]);
    end
  end
`endif

endmodule
