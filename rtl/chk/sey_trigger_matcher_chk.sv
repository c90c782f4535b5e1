module sey_trigger_matcher_chk
  import sey_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   xing_i,
    input logic                   l1a_i,
    input logic                   quiet_i,
    input logic                   row_strobe_i,
    input logic                   row_seen_i,
    input logic                   row_hit_i,
    input logic                   accept_i,
    input logic                   join_i,
    input logic                   close_i,
    input logic                   run_write_i,
    input logic  [      EvtW-1:0] accept_evt_i,
    input logic  [   WindowW-1:0] window_i,
    input logic  [StubCountW-1:0] trunc_limit_i,
    input logic                   row_we_i,
    input logic  [ RingAddrW-1:0] row_addr_i,
    input logic                   desc_we_i,
    // the restart mark is the builder's concern and is checked against the model
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t                  desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   credit_take_i,
    input logic                   run_take_i,
    input logic  [           6:0] credits_free_i,
    input logic  [           2:0] runs_free_i
);

  localparam int Depth = 16;
  localparam int IndexW = $clog2(Depth);
  localparam int CrossingW = 32;

  typedef logic [CrossingW-1:0] crossing_t;

  typedef struct packed {
    logic [EvtW-1:0]       evt;
    logic [RunCountW-1:0]  count;
    logic [WindowW-1:0]    rows;
    logic [StubCountW-1:0] trunc_limit;
    crossing_t             crossing;
  } group_t;

  // crossing of each step, and the ring address of each written row
  crossing_t                 step_crossing_q;
  crossing_t                 last_step_q;
  logic      [    Depth-1:0] written_q;
  logic      [RingAddrW-1:0] address_q       [Depth];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_crossing_q <= '0;
      last_step_q <= '0;
      written_q <= '0;
    end else if (xing_i) begin
      step_crossing_q <= step_crossing_q + 1'b1;
      last_step_q <= step_crossing_q;
      written_q[step_crossing_q[IndexW-1:0]] <= row_we_i;
      address_q[step_crossing_q[IndexW-1:0]] <= row_addr_i;
    end
  end

  // Window size at the step of each accept. The truncation limit is the one in force in the
  // crossing of the accept, taken in the first cycle of every crossing, and the step that ends a
  // crossing takes its accept.
  logic [   WindowW-1:0] rows_now;
  logic [StubCountW-1:0] limit_now;
  logic [StubCountW-1:0] crossing_limit_q;
  logic                  crossing_seen_q;
  logic                  l1a_seen_q;

  assign rows_now = (window_i == '0) ? WindowW'(1) :
      (window_i > WindowW'(WindowMax)) ? WindowW'(WindowMax) : window_i;
  assign limit_now = (trunc_limit_i == '0) ? StubCountW'(1) :
      (trunc_limit_i > StubCountW'(TruncMax)) ? StubCountW'(TruncMax) : trunc_limit_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      l1a_seen_q <= 1'b0;
      crossing_seen_q <= 1'b0;
    end else begin
      l1a_seen_q <= l1a_i || (l1a_seen_q && !xing_i);
      crossing_seen_q <= crossing_seen_q || xing_i;
    end
    if (xing_i) begin
      crossing_limit_q <= limit_now;
    end
  end

  // accepts in order, a run counted as one group
  group_t              group_q[Depth];
  logic   [IndexW-1:0] head_q;
  logic   [IndexW-1:0] tail_q;
  logic   [  IndexW:0] fill_q;
  group_t              head;
  logic                push;
  logic                pop;

  assign push = accept_i && !join_i;
  assign pop  = desc_we_i && fill_q != '0;
  assign head = group_q[head_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      fill_q <= '0;
    end else begin
      if (push) begin
        group_q[tail_q] <= '{
            evt: accept_evt_i,
            count: RunCountW'(1),
            rows: rows_now,
            trunc_limit: crossing_limit_q,
            crossing: step_crossing_q
        };
        tail_q <= tail_q + 1'b1;
      end else if (join_i && group_q[tail_q-1'b1].count != '1) begin
        group_q[tail_q-1'b1].count <= group_q[tail_q-1'b1].count + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      fill_q <= fill_q + IndexW'(push) - IndexW'(pop);
    end
  end

  // the rows of a window: written in the K + N crossings after its accept, contiguous in the ring
  // the row summaries are checked against the model, only the ring position is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  window_desc_t window;
  run_desc_t    run;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         rows_ok;
  crossing_t    close;

  assign window = window_desc_t'(desc_i.body);
  assign run    = run_desc_t'(desc_i.body[RunDescW-1:0]);
  assign close  = head.crossing + crossing_t'(MatchOffsetK) + crossing_t'(head.rows) - 1'b1;

  always_comb begin
    rows_ok = window.rows != '0 && window.rows <= WindowW'(WindowMax);
    for (int offset = 0; offset < WindowMax; offset++) begin
      logic [IndexW-1:0] index;
      index = last_step_q[IndexW-1:0] - IndexW'(offset);
      if (offset < int'(window.rows)) begin
        rows_ok &= written_q[index];
        rows_ok &= address_q[index] == window.start + RingAddrW'(window.rows) - RingAddrW'(offset + 1);
      end
    end
  end

  // crossing schedule, and a limit that holds through each crossing
  assert property (@(posedge clk_i) disable iff (!rst_ni) xing_i |=> !xing_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   crossing_seen_q && !xing_i |-> limit_now == crossing_limit_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_we_i |-> xing_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_hit_i |-> row_seen_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_strobe_i && row_seen_i |-> xing_i);

  // quiet exactly while no accept is pending and every window and run has its descriptor
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   quiet_i == (!l1a_i && !l1a_seen_q && (fill_q - (IndexW + 1)'(pop)) == '0));

  // at most one descriptor per crossing, and run entries and credits only when free
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(close_i && run_write_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_we_i |-> $past(xing_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_take_i |-> desc_we_i && desc_i.is_run);
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_we_i && desc_i.is_run |-> run_take_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_take_i |-> runs_free_i != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_take_i |-> credits_free_i != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_take_i |-> $past(accept_i));

  // descriptors in accept order, each with the event counter of its first accept
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_we_i |-> fill_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> fill_q < (IndexW + 1)'(Depth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_we_i |-> desc_i.evt == head.evt);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   desc_we_i |-> (desc_i.is_run ? run.count : RunCountW'(1)) == head.count);

  // window size and truncation limit of the first accept
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   desc_we_i |-> (desc_i.is_run ? run.rows : window.rows) == head.rows);
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_we_i && !desc_i.is_run |->
                   window.trunc_limit == head.trunc_limit);

  // each window closes K + N - 1 crossings after its accept, with every row written once
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_we_i && !desc_i.is_run |->
                   close == last_step_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_we_i && !desc_i.is_run |-> rows_ok);

  // a run is never written before its first event's window would have closed
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_we_i && desc_i.is_run |->
                   crossing_t'(last_step_q - head.crossing) >= crossing_t'(MatchOffsetK) +
                   crossing_t'(head.rows) - 1'b1);

endmodule
