module sey_ebuf_formal
  import sey_pkg::*;
#(
    parameter int Credits = 2,
    parameter int Runs = 1,
    parameter int MaxWindow = 2,
    parameter int Track = 8,
    parameter bit Progress = 1'b1,
    parameter bit FollowDesc = 1'b1
) (
    input logic                         clk_i,
    input logic                         row_write_in,
    input status_e [               1:0] status_in,
    input logic                         credit_in,
    input logic                         desc_write_in,
    input logic                         desc_run_in,
    input logic    [       WindowW-1:0] rows_in,
    input logic    [     RingAddrW-1:0] start_in,
    input desc_t                        desc_seed,
    input logic                         desc_ready_in,
    input logic                         item_ready_in,
    input logic    [               6:0] throttle_high_seed,
    input logic    [               6:0] throttle_low_seed,
    input logic    [ReturnCreditsW-1:0] credits_back_in,
    input logic    [   ReturnRunsW-1:0] runs_back_in
);

  localparam int Links = 2;
  localparam int RingRows = 256;
  localparam int CountW = 7;
  localparam int TrackW = $clog2(Track);

  // A window's last item is taken within DrainLead + rows * (Links + 1) cycles in which the
  // builder is ready, counted from its descriptor, and a waiting descriptor is offered within
  // OfferBound cycles once no window is open.
  localparam int DrainLead = 3;
  localparam int OfferBound = 3;

  typedef logic [CountW-1:0] count_t;

  sey_cfg_if cfg ();
  sey_ring_if ring ();
  sey_ebuf_if ebuf ();
  sey_return_if ret ();

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  logic [6:0] throttle_high_in;
  logic [6:0] throttle_low_in;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      throttle_high_in <= throttle_high_seed;
      throttle_low_in  <= throttle_low_seed;
    end
  end

  assign cfg.throttle_high = throttle_high_in;
  assign cfg.throttle_low  = throttle_low_in;

  // Only the fields that steer the buffer are free unless the descriptors are followed through the
  // queue. The row data is proved in the readout harness.
  // The matcher side keeps to the matcher's rules: rows in the crossing cycle, descriptors and
  // credit takes in the other cycle, a window descriptor only for a credit already taken, a run
  // descriptor only with a free run entry.
  logic                         phase_q;
  logic         [RingAddrW-1:0] row_address_q;
  count_t                       owed_q;
  logic                         row_write;
  logic                         credit_take;
  logic                         window_write;
  logic                         run_write;
  logic                         desc_write;
  desc_t                        desc;
  window_desc_t                 window;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      phase_q <= 1'b1;
      row_address_q <= '0;
      owed_q <= '0;
    end else begin
      phase_q <= !phase_q;
      if (row_write) row_address_q <= row_address_q + 1'b1;
      owed_q <= owed_q + count_t'(credit_take) - count_t'(window_write);
    end
  end

  assign row_write = rst_n && phase_q && row_write_in;
  assign credit_take = rst_n && !phase_q && credit_in && ring.credits_free != '0;
  assign window_write = rst_n && !phase_q && desc_write_in && !desc_run_in && owed_q != '0;
  assign run_write = rst_n && !phase_q && desc_write_in && desc_run_in && ring.runs_free != '0;
  assign desc_write = window_write || run_write;

  always_comb begin
    window = FollowDesc ? window_desc_t'(desc_seed.body) : '0;
    window.start = start_in;
    window.rows = rows_in;
    desc = FollowDesc ? desc_seed : '0;
    desc.is_run = desc_run_in;
    if (desc_run_in) begin
      desc.body = FollowDesc ? desc_seed.body : WindowDescW'(1);
    end else begin
      desc.body = window;
    end
  end

  always_comb begin
    ring.row = '0;
    for (int link = 0; link < Links; link++) begin
      ring.row[link].status = status_in[link];
    end
  end
  assign ring.row_we = row_write;
  assign ring.row_addr = row_address_q;
  assign ring.desc_we = desc_write;
  assign ring.desc = desc;
  assign ring.credit_take = credit_take;
  assign ring.run_take = run_write;

  assign ebuf.desc_ready = desc_ready_in;
  assign ebuf.item_ready = item_ready_in;

  logic       throttle;
  logic [6:0] in_use;
  logic [1:0] ecc_single;
  logic [1:0] ecc_double;
  logic       buffer_seu;

  sey_event_buffer #(
      .Links   (Links),
      .Credits (Credits),
      .Runs    (Runs),
      .RingRows(RingRows)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cfg         (cfg),
      .ring        (ring),
      .ebuf        (ebuf),
      .ret         (ret),
      .throttle_o  (throttle),
      .in_use_o    (in_use),
      .ecc_single_o(ecc_single),
      .ecc_double_o(ecc_double),
      .seu_o       (buffer_seu)
  );

  // descriptors in write order
  logic                      written_run      [Track];
  desc_t                     written_desc     [Track];
  logic         [TrackW-1:0] write_index_q;
  logic         [TrackW-1:0] read_index_q;
  count_t                    queued_q;

  // the builder side
  logic                      desc_take;
  logic                      item_take;
  logic                      window_begin;
  logic                      window_end;
  logic                      credit_done;
  logic                      run_done;
  logic                      run_empty;
  run_desc_t                 taken_run;
  count_t                    credit_back;
  logic         [       2:0] run_back;
  count_t                    done_credits_q;
  logic         [       2:0] done_runs_q;
  logic                      open_q;
  window_desc_t              taken_window;
  count_t                    rows_q;
  count_t                    held_q;
  logic         [       2:0] runs_held_q;
  count_t                    drain_wait_q;
  count_t                    drain_bound;
  count_t                    offer_wait_q;
  count_t                    windows_queued_q;

  assign desc_take = rst_n && ebuf.desc_valid && ebuf.desc_ready;
  assign item_take = rst_n && ebuf.item_valid && ebuf.item_ready;
  assign window_begin = desc_take && !ebuf.desc.is_run && !ebuf.desc_error;
  assign window_end = item_take && ebuf.item_last;
  assign taken_window = window_desc_t'(ebuf.desc.body);

  // A fragment read to its end holds its credit or run entry until the outputs give it back, in
  // any later cycle and several in one cycle. A decoded run of no events builds no fragment, and
  // the buffer returns its entry at the take.
  assign credit_done = (open_q && window_end) ||
      (desc_take && !ebuf.desc.is_run && ebuf.desc_error);
  assign taken_run = run_desc_t'(ebuf.desc.body[RunDescW-1:0]);
  assign run_empty = desc_take && ebuf.desc.is_run && !ebuf.desc_error && taken_run.count == '0;
  assign run_done = desc_take && ebuf.desc.is_run && !run_empty;
  assign credit_back = count_t'(credits_back_in) <= done_credits_q ? count_t'(credits_back_in) :
      done_credits_q;
  assign run_back = 3'(runs_back_in) <= done_runs_q ? 3'(runs_back_in) : done_runs_q;
  assign ret.credits = ReturnCreditsW'(credit_back);
  assign ret.runs = ReturnRunsW'(run_back);
  assign drain_bound = count_t'(DrainLead) + count_t'(rows_q) * count_t'(Links + 1);

  always_ff @(posedge clk_i) begin
    if (desc_write) begin
      written_run[write_index_q]  <= desc.is_run;
      written_desc[write_index_q] <= desc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      write_index_q <= '0;
      read_index_q <= '0;
      queued_q <= '0;
      open_q <= 1'b0;
      held_q <= '0;
      runs_held_q <= '0;
      done_credits_q <= '0;
      done_runs_q <= '0;
      drain_wait_q <= '0;
      offer_wait_q <= '0;
      windows_queued_q <= '0;
    end else begin
      windows_queued_q <= windows_queued_q + count_t'(window_write) -
          count_t'(desc_take && !ebuf.desc.is_run);
      if (desc_write) write_index_q <= write_index_q + 1'b1;
      if (desc_take) read_index_q <= read_index_q + 1'b1;
      queued_q <= queued_q + count_t'(desc_write) - count_t'(desc_take);
      held_q <= held_q + count_t'(credit_take) - credit_back;
      runs_held_q <= runs_held_q + 3'(run_write) - run_back - 3'(run_empty);
      done_credits_q <= done_credits_q + count_t'(credit_done) - credit_back;
      done_runs_q <= done_runs_q + 3'(run_done) - run_back;

      if (window_begin) begin
        open_q <= 1'b1;
        rows_q <= (taken_window.rows == '0) ? count_t'(1) : count_t'(taken_window.rows);
        drain_wait_q <= '0;
      end else if (window_end) begin
        open_q <= 1'b0;
      end else if (open_q && item_ready_in) begin
        drain_wait_q <= drain_wait_q + 1'b1;
      end

      if (queued_q != '0 && !open_q && !ebuf.desc_valid) begin
        offer_wait_q <= offer_wait_q + 1'b1;
      end else begin
        offer_wait_q <= '0;
      end
    end
  end

  // the matcher writes windows of one to MaxWindow rows
  always_comb begin
    assume (!window_write || (rows_in != '0 && rows_in <= WindowW'(MaxWindow)));
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      // every credit and run entry owned once, until the outputs return it after its fragments
      // are read, or a run of no events returns it at the take
      assert (ring.credits_free == count_t'(Credits) - held_q);
      assert (ring.runs_free == 3'(Runs) - runs_held_q);

      // descriptors in write order, none made up, and never during a window
      if (ebuf.desc_valid) begin
        assert (queued_q != '0);
        assert (!open_q);
      end
      if (desc_take) begin
        assert (ebuf.desc.is_run == written_run[read_index_q]);
      end

      // every descriptor leaves the queue as it was written, whatever single upsets its reads take
      if (FollowDesc && desc_take) begin
        assert (!ebuf.desc_error);
        assert (ebuf.desc == written_desc[read_index_q]);
      end

      // items only inside a window
      if (ebuf.item_valid) begin
        assert (open_q);
      end

      // progress within a bound
      if (Progress) begin
        if (open_q) begin
          assert (drain_wait_q <= drain_bound);
        end
        assert (offer_wait_q <= count_t'(OfferBound));
      end
    end
  end

  // Auxiliary invariants for the unbounded proof. They tie the harness counters to the queue
  // pointers and the ring state, which induction cannot relate on its own.
  typedef logic [DescAddrW:0] pointer_t;

  pointer_t              queue_fill;
  logic                  queue_in_flight;
  logic                  queue_out_valid;
  logic     [TrackW-1:0] kind_index;
  logic     [ Track-1:0] kind_match;

  assign queue_fill = u_buffer.u_desc_queue.queue_q.write_pointer -
      u_buffer.u_desc_queue.queue_q.read_pointer;
  assign queue_in_flight = u_buffer.u_desc_queue.queue_q.in_flight;
  assign queue_out_valid = u_buffer.u_desc_queue.queue_q.out_valid;
  assign kind_index = read_index_q + TrackW'(queue_out_valid) + TrackW'(queue_in_flight);

  // the ring pipeline holds exactly one last mark while busy, behind every other row
  logic ring_read_busy;
  logic rows_done;
  logic fetch;
  logic held;
  logic row;
  logic head;
  logic spare;
  logic held_last;
  logic row_last;
  logic head_last;
  logic spare_last;
  logic row_items;

  assign ring_read_busy = u_buffer.u_ring.read_q.busy;
  assign rows_done = u_buffer.u_ring.read_q.rows_left == '0;
  assign fetch = u_buffer.u_ring.read_q.fetch_valid;
  assign held = u_buffer.u_ring.read_q.held_valid;
  assign row = u_buffer.u_ring.read_q.row_valid;
  assign head = u_buffer.u_ring.skid_q.head_valid;
  assign spare = u_buffer.u_ring.skid_q.spare_valid;
  assign held_last = held && u_buffer.u_ring.read_q.held_last;
  assign row_last = row && u_buffer.u_ring.read_q.row_last;
  assign head_last = head && u_buffer.u_ring.head_q.last;
  assign spare_last = spare && u_buffer.u_ring.spare_q.last;
  assign row_items = u_buffer.u_ring.read_q.xing_pending || u_buffer.u_ring.read_q.pending != '0;

  // windows among the queued descriptors, from the harness record
  count_t windows_recorded;

  always_comb begin
    windows_recorded = '0;
    for (int entry = 0; entry < Track; entry++) begin
      if (count_t'(entry) < queued_q && !written_run[read_index_q+TrackW'(entry)]) begin
        windows_recorded = windows_recorded + 1'b1;
      end
    end
  end

  // every stored kind matches the harness record of its write
  always_comb begin
    for (int entry = 0; entry < Track; entry++) begin
      kind_match[entry] = pointer_t'(entry) >= queue_fill ||
          u_buffer.u_desc_queue.kind_q[u_buffer.u_desc_queue.queue_q.read_pointer[DescAddrW-1:0] +
          DescAddrW'(entry)] == written_run[kind_index + TrackW'(entry)];
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      assert (open_q == u_buffer.ring_busy);
      assert (held_q == owed_q + windows_queued_q + count_t'(open_q) + done_credits_q);
      assert (count_t'(runs_held_q) == queued_q - windows_queued_q + count_t'(done_runs_q));
      assert (held_q <= count_t'(Credits));
      assert (owed_q <= count_t'(Credits) && windows_queued_q <= count_t'(Credits));
      assert (windows_queued_q == windows_recorded);
      assert (runs_held_q <= 3'(Runs));
      assert (done_credits_q <= count_t'(Credits) && done_runs_q <= 3'(Runs));
      assert (!(queue_in_flight && queue_out_valid));
      assert (queued_q == count_t'(queue_fill) + count_t'(queue_in_flight) +
          count_t'(queue_out_valid));
      assert (queued_q <= count_t'(Credits + Runs));
      assert (queue_fill <= pointer_t'(Credits + Runs));
      assert (TrackW'(queued_q) == write_index_q - read_index_q);
      assert (!queue_out_valid ||
          u_buffer.u_desc_queue.queue_q.out_run == written_run[read_index_q]);
      assert (!queue_in_flight ||
          u_buffer.u_desc_queue.queue_q.in_flight_run ==
          written_run[read_index_q + TrackW'(queue_out_valid)]);
      assert (&kind_match);

      assert (!spare || head);
      assert (ring_read_busy || (!head && !held && !row && rows_done));
      assert (ring_read_busy || !fetch ||
          (queue_out_valid && !u_buffer.u_desc_queue.queue_q.out_run));
      assert (!ring_read_busy || !fetch || u_buffer.u_ring.read_q.fetch_last == rows_done);
      assert (!held || u_buffer.u_ring.read_q.held_last == (rows_done && !fetch));
      assert (!row || row_items);
      assert (!row || row_last || fetch || held || !rows_done);
      assert (!row_last || (!fetch && !held && rows_done));
      assert (!spare_last || (!row && !fetch && !held && rows_done && !head_last));
      assert (!head_last || (!spare && !row && !fetch && !held && rows_done));
      assert (!ring_read_busy || !rows_done || fetch || held || row || head_last || spare_last);
    end
  end

  // Auxiliary invariants when the descriptors are followed. Every stored word is the code of its
  // descriptor, and a word read out differs from it in at most one bit of each macro.
  localparam int Copies = 2;
  localparam int Tiles = 2;
  localparam int TileW = DescHalfW;

  typedef logic [Tiles*DescHalfDataW-1:0] desc_data_t;
  typedef logic [Tiles*TileW-1:0] desc_code_t;

  desc_data_t                    written_data    [Track];
  desc_code_t                    written_code    [Track];
  logic       [      TrackW-1:0] in_flight_index;
  logic       [Copies*Tiles-1:0] stored_match;
  logic       [Copies*Tiles-1:0] read_match;
  logic       [Copies*Tiles-1:0] out_match;

  assign in_flight_index = read_index_q + TrackW'(queue_out_valid);

  for (genvar entry = 0; entry < Track; entry++) begin : gen_code
    assign written_data[entry] = desc_data_t'(written_desc[entry]);
    for (genvar tile = 0; tile < Tiles; tile++) begin : gen_tile
      sey_secded_enc #(
          .DataW (DescHalfDataW),
          .CheckW(DescHalfCheckW)
      ) u_enc (
          .data_i(written_data[entry][tile*DescHalfDataW+:DescHalfDataW]),
          .code_o(written_code[entry][tile*TileW+:TileW])
      );
    end
  end

  function automatic logic one_bit_at_most(logic [TileW-1:0] value);
    return (value & (value - 1'b1)) == '0;
  endfunction

  // The memory checks stay in the formal flow, because names inside the macro wrapper do not
  // resolve in Verilator.
`ifdef SEY_FREE_RAM
  assign stored_match = '1;
  assign read_match   = '1;
`elsif VERILATOR
  assign stored_match = '1;
  assign read_match   = '1;
`else
  for (genvar copy = 0; copy < Copies; copy++) begin : gen_copy_match
    for (genvar tile = 0; tile < Tiles; tile++) begin : gen_tile_match
      always_comb begin
        stored_match[copy*Tiles+tile] = 1'b1;
        for (int entry = 0; entry < Track; entry++) begin
          if (pointer_t'(entry) < queue_fill &&
              u_buffer.u_desc_queue.gen_copy[copy].u_ram.gen_tile[tile].gen_macro.u_macro.memory[
                  u_buffer.u_desc_queue.queue_q.read_pointer[DescAddrW-1:0] + DescAddrW'(entry)] !=
              written_code[kind_index+TrackW'(entry)][tile*TileW+:TileW]) begin
            stored_match[copy*Tiles+tile] = 1'b0;
          end
        end
      end
      assign read_match[copy*Tiles+tile] = !queue_in_flight || one_bit_at_most(
          u_buffer.u_desc_queue.gen_copy[copy].u_ram.gen_tile[tile].gen_macro.u_macro.rdata_q ^
          written_code[in_flight_index][tile*TileW+:TileW]
      );
    end
  end
`endif

  for (genvar copy = 0; copy < Copies; copy++) begin : gen_copy_out
    for (genvar tile = 0; tile < Tiles; tile++) begin : gen_tile_out
      assign out_match[copy*Tiles+tile] = !queue_out_valid || one_bit_at_most(
          u_buffer.u_desc_queue.out_code_q[copy][tile*TileW+:TileW] ^
          written_code[read_index_q][tile*TileW+:TileW]
      );
    end
  end

  always @(posedge clk_i) begin
    if (rst_n && FollowDesc) begin
      assert (&stored_match);
      assert (&read_match);
      assert (&out_match);
      for (int entry = 0; entry < Track; entry++) begin
        assert (count_t'(TrackW'(TrackW'(entry) - read_index_q)) >= queued_q ||
                written_desc[entry].is_run == written_run[entry]);
      end
    end
  end

`ifdef VERILATOR
  // the same properties as concurrent assertions, for simulation
  window_rows :
  assume property (@(posedge clk_i) disable iff (!rst_n)
      window_write |-> rows_in != '0 && rows_in <= WindowW'(MaxWindow));

  credits_owned :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ring.credits_free == count_t'(Credits) - held_q);
  runs_owned :
  assert property (@(posedge clk_i) disable iff (!rst_n) ring.runs_free == 3'(Runs) - runs_held_q);
  desc_written :
  assert property (@(posedge clk_i) disable iff (!rst_n) ebuf.desc_valid |-> queued_q != '0);
  desc_between_windows :
  assert property (@(posedge clk_i) disable iff (!rst_n) ebuf.desc_valid |-> !open_q);
  desc_kind_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      desc_take |-> ebuf.desc.is_run == written_run[read_index_q]);
  if (FollowDesc) begin : gen_follow
    desc_intact :
    assert property (@(posedge clk_i) disable iff (!rst_n) desc_take |-> !ebuf.desc_error);
    desc_as_written :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        desc_take |-> ebuf.desc == written_desc[read_index_q]);
    desc_out :
    assert property (@(posedge clk_i) disable iff (!rst_n) &out_match);
  end
  item_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_n) ebuf.item_valid |-> open_q);
  if (Progress) begin : gen_progress
    window_drained :
    assert property (@(posedge clk_i) disable iff (!rst_n) open_q |-> drain_wait_q <= drain_bound);
    desc_offered :
    assert property (@(posedge clk_i) disable iff (!rst_n) offer_wait_q <= count_t'(OfferBound));
  end

  // auxiliary invariants
  window_open_busy :
  assert property (@(posedge clk_i) disable iff (!rst_n) open_q == u_buffer.ring_busy);
  credits_held :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      held_q == owed_q + windows_queued_q + count_t'(open_q) + done_credits_q);
  runs_queued :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      count_t'(runs_held_q) == queued_q - windows_queued_q + count_t'(done_runs_q));
  credits_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n) held_q <= count_t'(Credits));
  window_counts_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      owed_q <= count_t'(Credits) && windows_queued_q <= count_t'(Credits));
  windows_recorded_count :
  assert property (@(posedge clk_i) disable iff (!rst_n) windows_queued_q == windows_recorded);
  runs_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n) runs_held_q <= 3'(Runs));
  done_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      done_credits_q <= count_t'(Credits) && done_runs_q <= 3'(Runs));
  queue_slot_single :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(queue_in_flight && queue_out_valid));
  queue_count :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      queued_q == count_t'(queue_fill) + count_t'(queue_in_flight) + count_t'(queue_out_valid));
  queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n) queued_q <= count_t'(Credits + Runs));
  queue_fill_bound :
  assert property (@(posedge clk_i) disable iff (!rst_n) queue_fill <= pointer_t'(Credits + Runs));
  track_count :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      TrackW'(queued_q) == write_index_q - read_index_q);
  out_kind :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      queue_out_valid |-> u_buffer.u_desc_queue.queue_q.out_run == written_run[read_index_q]);
  in_flight_kind :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      queue_in_flight |-> u_buffer.u_desc_queue.queue_q.in_flight_run ==
      written_run[read_index_q + TrackW'(queue_out_valid)]);
  stored_kinds :
  assert property (@(posedge clk_i) disable iff (!rst_n) &kind_match);
  skid_order :
  assert property (@(posedge clk_i) disable iff (!rst_n) spare |-> head);
  ring_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !ring_read_busy |-> !head && !held && !row && rows_done);
  read_ahead_offered :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      !ring_read_busy && fetch |-> queue_out_valid && !u_buffer.u_desc_queue.queue_q.out_run);
  fetch_last_mark :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ring_read_busy && fetch |-> u_buffer.u_ring.read_q.fetch_last == rows_done);
  held_last_mark :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      held |-> u_buffer.u_ring.read_q.held_last == (rows_done && !fetch));
  row_has_items :
  assert property (@(posedge clk_i) disable iff (!rst_n) row |-> row_items);
  row_followed :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      row && !row_last |-> fetch || held || !rows_done);
  row_last_mark :
  assert property (@(posedge clk_i) disable iff (!rst_n) row_last |-> !fetch && !held && rows_done);
  spare_last_mark :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      spare_last |-> !row && !fetch && !held && rows_done && !head_last);
  head_last_mark :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      head_last |-> !spare && !row && !fetch && !held && rows_done);
  last_pending :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      ring_read_busy && rows_done |-> fetch || held || row || head_last || spare_last);
`endif

  // the bounds are reached, so they are the worst case within the depth
  localparam int Reaches = 8;

  logic [Reaches-1:0] reach;
  logic               drained_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      drained_q <= 1'b0;
    end else if (open_q && window_end) begin
      drained_q <= 1'b1;
    end
  end

  assign reach[0] = open_q && window_end && drain_wait_q == drain_bound &&
      rows_q == count_t'(MaxWindow);
  assign reach[1] = offer_wait_q == count_t'(OfferBound);
  assign reach[2] = credit_take && ring.credits_free == count_t'(1);
  assign reach[3] = desc_take && ebuf.desc.is_run && queued_q > count_t'(1);
  assign reach[4] = credit_take && credit_back != '0;
  // a window after the first drained at the bound
  assign reach[5] = reach[0] && drained_q;
  // returns held back and then given several at once
  assign reach[6] = credit_back > count_t'(1);
  assign reach[7] = run_back != '0 && credit_back != '0;

  always @(posedge clk_i) begin
    if (rst_n) begin
      cover (reach[0]);
      cover (reach[1]);
      cover (reach[2]);
      cover (reach[3]);
      cover (reach[4]);
      cover (reach[5]);
      cover (reach[6]);
      cover (reach[7]);
    end
  end

`ifdef VERILATOR
  for (genvar index = 0; index < Reaches; index++) begin : gen_reach
    cover property (@(posedge clk_i) disable iff (!rst_n) reach[index]);
  end
`endif

endmodule
