module sey_event_buffer_chk
  import sey_pkg::*;
#(
    parameter int Links = NumLinks,
    parameter int Credits = WindowCredits,
    parameter int Runs = RunEntries,
    parameter int RingRows = RingDepth
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         row_we_i,
    input logic         [RingAddrW-1:0] row_addr_i,
    input aligned_row_t                 row_i,
    input logic                         desc_we_i,
    input desc_t                        desc_write_i,
    input logic                         credit_take_i,
    input logic                         run_take_i,
    input logic         [ReturnCreditsW-1:0] return_credits_i,
    input logic         [ReturnRunsW-1:0] return_runs_i,
    input logic         [          6:0] credits_free_i,
    input logic         [          2:0] runs_free_i,
    input logic         [          6:0] in_use_i,
    input logic                         desc_valid_i,
    input logic                         desc_ready_i,
    input desc_t                        desc_i,
    input logic                         desc_error_i,
    input logic                         desc_run_i,
    input logic                         item_valid_i,
    input logic                         item_ready_i,
    input logic                         item_is_xing_i,
    input logic                         item_last_i,
    input logic         [  StreamW-1:0] item_data_i,
    input logic                         item_errored_i,
    input logic         [ LinkIdxW-1:0] item_link_i,
    input logic                         item_ring_error_i,
    input logic                         throttle_i,
    input logic         [          6:0] throttle_high_i,
    input logic         [          6:0] throttle_low_i,
    input logic                         read_busy_i,
    input logic                         fetch_valid_i,
    input logic                         held_valid_i,
    input logic                         capture_i,
    input logic                         load_i,
    input logic                         ram_req_i,
    input logic         [RingAddrW-1:0] ram_address_i
);

  localparam int RowAddrW = $clog2(RingRows);
  localparam int PatternW = StreamW / 2;
  localparam logic [PatternW-1:0] LinkMask = PatternW'((1 << Links) - 1);

  logic desc_take;
  logic item_take;

  assign desc_take = desc_valid_i && desc_ready_i;
  assign item_take = item_valid_i && item_ready_i;

  // nothing offered and no throttle in the first cycle after a reset
  logic in_reset_q;

  always_ff @(posedge clk_i) begin
    in_reset_q <= !rst_ni;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_reset_q |->
                   !desc_valid_i && !item_valid_i && !throttle_i);

  // handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_i && !desc_ready_i |=>
                   desc_valid_i && $stable(
      desc_i
  ) && $stable(
      desc_error_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_valid_i && !item_ready_i |=>
                   item_valid_i && $stable(
      item_is_xing_i
  ) && $stable(
      item_last_i
  ) && $stable(
      item_data_i
  ) && $stable(
      item_errored_i
  ) && $stable(
      item_link_i
  ));

  // never more entries taken than exist
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_free_i <= 7'(Credits));
  assert property (@(posedge clk_i) disable iff (!rst_ni) runs_free_i <= 3'(Runs));
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_take_i |-> credits_free_i != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_take_i |-> runs_free_i != '0);

  // descriptors leave in the order written; a queue of every entry the ring can hold
  desc_t               written_q     [DescDepth];
  logic  [DescAddrW:0] write_count_q;
  logic  [DescAddrW:0] read_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_count_q <= '0;
      read_count_q  <= '0;
    end else begin
      if (desc_we_i) begin
        written_q[write_count_q[DescAddrW-1:0]] <= desc_write_i;
        write_count_q <= write_count_q + 1'b1;
      end
      if (desc_take) begin
        read_count_q <= read_count_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_we_i |->
                   (DescAddrW + 1)'(write_count_q - read_count_q) < (DescAddrW + 1)'(DescDepth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_i |->
                   write_count_q != read_count_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_take && !desc_error_i |->
                   desc_i == written_q[read_count_q[DescAddrW-1:0]]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_take |->
                   desc_i.is_run == written_q[read_count_q[DescAddrW-1:0]].is_run);
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_take |->
                   desc_run_i == written_q[read_count_q[DescAddrW-1:0]].is_run);

  // Entries in use, counted here from the takes and returns. Credits and run entries come back
  // through the return port, except the entry of a run of no events, which returns at its take.
  // The kind and count come from the descriptor as written.
  logic      [InUseW-1:0] credits_used_q;
  logic      [InUseW-1:0] runs_used_q;
  logic      [InUseW-1:0] used;
  // only the kind of the entry and the count of a run are used here
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                  taken;
  run_desc_t              taken_run;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   empty_run_back;

  assign taken = written_q[read_count_q[DescAddrW-1:0]];
  assign taken_run = run_desc_t'(taken.body[RunDescW-1:0]);
  assign empty_run_back = desc_take && !desc_error_i && taken.is_run && taken_run.count == '0;
  assign used = credits_used_q + runs_used_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      credits_used_q <= '0;
      runs_used_q <= '0;
    end else begin
      credits_used_q <= credits_used_q + InUseW'(credit_take_i) - InUseW'(return_credits_i);
      runs_used_q <= runs_used_q + InUseW'(run_take_i) - InUseW'(return_runs_i) -
          InUseW'(empty_run_back);
    end
  end

  // nothing is returned that is not held
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   InUseW'(return_credits_i) <= credits_used_q)
  else $error("%0d credits returned, %0d held", return_credits_i, credits_used_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   InUseW'(return_runs_i) + InUseW'(empty_run_back) <= runs_used_q)
  else $error("%0d run entries returned, %0d held", return_runs_i, runs_used_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_used_q <= InUseW'(Credits));
  assert property (@(posedge clk_i) disable iff (!rst_ni) runs_used_q <= InUseW'(Runs));

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_use_i == used)
  else $error("entries in use %0d, counted %0d", in_use_i, used);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   credits_free_i == 7'(Credits - int'(credits_used_q)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   runs_free_i == 3'(Runs - int'(runs_used_q)));

  // Throttle is set when the count reaches the high mark and cleared when it falls to the low mark,
  // one cycle after the count. A count that meets both marks sets it.
  assert property (@(posedge clk_i) disable iff (!rst_ni) used >= throttle_high_i |=> throttle_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   used <= throttle_low_i && used < throttle_high_i |=> !throttle_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   used > throttle_low_i && used < throttle_high_i |=> $stable(
      throttle_i
  ));

  // shadow of the ring as written
  aligned_word_t [Links-1:0] shadow_q[RingRows];

  always_ff @(posedge clk_i) begin
    if (row_we_i) begin
      shadow_q[row_addr_i[RowAddrW-1:0]] <= row_i[Links-1:0];
    end
  end

  // window items: one crossing word per row, then the stub words it announces, in link order
  // only the ring position of the window is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  window_desc_t                 window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         open_q;
  logic          [RowAddrW-1:0] address_q;
  logic          [ WindowW-1:0] rows_left_q;
  logic          [PatternW-1:0] announced_q;
  aligned_word_t [   Links-1:0] shadow_row;
  logic          [PatternW-1:0] valid_bits;
  logic          [PatternW-1:0] error_bits;
  logic                         stub_ok;
  logic          [PatternW-1:0] link_bit;
  logic          [PatternW-1:0] error_bits_q;
  logic          [RowAddrW-1:0] next_address;
  aligned_word_t [   Links-1:0] next_row;
  logic                         next_pattern_ok;

  assign window = window_desc_t'(desc_i.body);
  assign shadow_row = shadow_q[address_q];
  assign valid_bits = item_data_i[StreamW-1-:PatternW];
  assign error_bits = item_data_i[PatternW-1:0];
  assign link_bit = PatternW'(1) << item_link_i;

  // a stub word that is not flagged errored arrives as written
  always_comb begin
    stub_ok = 1'b1;
    for (int link = 0; link < Links; link++) begin
      if (int'(item_link_i) == link && !item_errored_i) begin
        stub_ok = shadow_row[link].status == StatusValid && item_data_i == shadow_row[link].stub;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      if (desc_take && !desc_error_i && !desc_i.is_run) begin
        open_q <= 1'b1;
        address_q <= window.start[RowAddrW-1:0] - 1'b1;
        rows_left_q <= window.rows;
        announced_q <= '0;
      end
      if (item_take) begin
        if (item_is_xing_i) begin
          address_q <= next_address;
          rows_left_q <= rows_left_q - 1'b1;
          announced_q <= valid_bits | error_bits;
          error_bits_q <= error_bits;
        end else begin
          announced_q <= announced_q & ~link_bit;
        end
        if (item_last_i) begin
          open_q <= 1'b0;
        end
      end
    end
  end

  // A crossing word announces the row after the one under check. A valid word is as written,
  // a word that was there never vanishes unless it is flagged errored, and a word errored in the
  // ring only is marked by the ring-error flag of its crossing word.

  assign next_address = address_q + 1'b1;
  assign next_row = shadow_q[next_address];

  always_comb begin
    next_pattern_ok = ((valid_bits | error_bits) & ~LinkMask) == '0;
    for (int link = 0; link < Links; link++) begin
      if (valid_bits[link]) begin
        next_pattern_ok &= !error_bits[link] && next_row[link].status == StatusValid;
      end else if (!error_bits[link]) begin
        next_pattern_ok &= next_row[link].status == StatusEmpty ||
            next_row[link].status == StatusMasked;
      end else begin
        next_pattern_ok &= next_row[link].status == StatusErrored || item_ring_error_i;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) item_valid_i |-> open_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_valid_i && !item_is_xing_i |->
                   !item_ring_error_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_i |-> !open_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_take && item_is_xing_i |->
                   announced_q == '0 && rows_left_q != '0 && next_pattern_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_take && !item_is_xing_i |->
                   (announced_q & link_bit) != '0 && (announced_q & (link_bit - 1'b1)) == '0 &&
                   item_errored_i == error_bits_q[item_link_i] && stub_ok);
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_take && item_last_i |->
                   (item_is_xing_i ? rows_left_q == WindowW'(1) && (valid_bits | error_bits) == '0
                   : rows_left_q == '0 && announced_q == link_bit));
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_take && !item_last_i |->
                   !(item_is_xing_i ? rows_left_q == WindowW'(1) && (valid_bits | error_bits) == '0
                   : rows_left_q == '0 && announced_q == link_bit));

  // Ring read stages. A row waits on the macro output until it is captured, and the raw row waits
  // in its register until the emit stage loads it. A read while the ring is idle fetches the first
  // row of the window descriptor on offer.
  logic                read_ahead;
  logic [RowAddrW-1:0] ahead_address_q;

  assign read_ahead = !read_busy_i && ram_req_i && !row_we_i;

  always_ff @(posedge clk_i) begin
    if (read_ahead) begin
      ahead_address_q <= ram_address_i[RowAddrW-1:0];
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_valid_i && ram_req_i &&
                   !row_we_i |-> capture_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_i |-> !held_valid_i || load_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_ahead |->
                   desc_valid_i && !desc_i.is_run &&
                   ram_address_i[RowAddrW-1:0] == window.start[RowAddrW-1:0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_busy_i && fetch_valid_i |->
                   desc_valid_i && !desc_i.is_run && ahead_address_q == window.start[RowAddrW-1:0]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_busy_i |-> !held_valid_i);

endmodule
