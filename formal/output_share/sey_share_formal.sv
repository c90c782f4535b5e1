module sey_share_formal
  import sey_pkg::*;
#(
    parameter int Depth = OutFifoDepth,
    parameter int FragmentWords = FragmentMax,
    parameter int MaxLength = 3,
    parameter bit Upsets = 1'b1,
    parameter bit Flushes = 1'b1,
    parameter bit Steer = 1'b0,
    parameter int CoverMask = -1
) (
    input logic                     clk_i,
    input logic                     valid_in,
    input logic    [           3:0] length_in,
    input return_e                  kind_in,
    input logic    [NumOutputs-1:0] enable_in,
    input logic    [NumOutputs-1:0] flush_in,
    input logic    [NumOutputs-1:0] ready_in
);

  localparam int LengthW = 4;
  localparam int IdW = 8;
  localparam int PointerW = $clog2(Depth) + 1;
  localparam int PadW = StreamW - IdW - 2 * LengthW - 2 - PointerW;
  localparam int LevelLimit = Depth - FragmentWords;
  localparam int SentBase = 0;
  localparam int DroppedBase = NumOutputs;
  localparam int FlipsCorrected = 2;

  // The harness keeps the last 32 words given to each output, or all of a smaller FIFO. With a
  // deeper FIFO the builder waits while an output holds 30 words. The macro models keep as many
  // words.
  localparam int Kept = Depth < 32 ? Depth : 32;
  localparam int KeptW = $clog2(Kept);
  localparam bit Bounded = Depth > Kept;
  localparam int Held = Bounded ? Kept - 2 : Depth;

  // A word accepted with ready held high follows the one before it at once, and the first word
  // into an empty output is at its port DrainLead cycles after the builder offered it.
  localparam int DrainLead = 4;

  if (MaxLength > FragmentWords) begin : gen_length_check
    $error("sey_share_formal builds fragments longer than the %0d words given", FragmentWords);
  end

  typedef logic [LengthW-1:0] length_t;
  typedef logic [IdW-1:0] id_t;
  typedef logic [PointerW-1:0] pointer_t;
  typedef logic [KeptW-1:0] slot_t;
  typedef logic [OutWordW-1:0] word_t;

  typedef struct packed {
    id_t                 id;
    length_t             index;
    length_t             length;
    logic [1:0]          kind;
    logic [PointerW-1:0] position;
    logic [PadW-1:0]     pad;
  } tag_t;

  // a word in the prefetch stages, as the FIFO keeps it
  typedef struct packed {
    logic [FramingW-1:0] framing;
    logic [StreamW-1:0]  data;
    logic                data_single;
    logic                data_double;
  } stage_t;

  sey_cfg_if cfg ();
  sey_frag_if frag ();
  sey_return_if ret ();
  sey_share_stat_if stat ();

  // reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_n <= 1'b1;
  end

  assign cfg.output_enable  = enable_in;
  assign cfg.output_flush   = Flushes ? flush_in : '0;
  assign stat.counter_clear = '0;

  logic                               fragment_event;
  logic                               ecc_single;
  logic                               ecc_double;
  logic                               framing_single;
  logic                               framing_double;
  logic                               share_seu;
  logic [NumOutputs-1:0][StreamW-1:0] tdata;
  logic [NumOutputs-1:0]              tvalid;
  logic [NumOutputs-1:0]              tlast;

  // counters stop at their largest value
  function automatic logic [CounterW-1:0] saturate(logic [CounterW-1:0] count,
                                                   logic [CounterW-1:0] step);
    logic [CounterW:0] sum;
    sum = {1'b0, count} + {1'b0, step};
    return sum[CounterW] ? '1 : sum[CounterW-1:0];
  endfunction

  function automatic logic tag_last(tag_t tag);
    return tag.index + 1'b1 == tag.length;
  endfunction

  function automatic logic [FramingW-1:0] tag_framing(tag_t tag);
    return framing_encode(tag_last(tag), return_e'(tag.kind));
  endfunction

  function automatic logic framing_near(logic [FramingW-1:0] field, tag_t tag);
    logic [FramingW-1:0] flips;
    int                  count;
    flips = field ^ tag_framing(tag);
    count = 0;
    for (int index = 0; index < FramingW; index++) begin
      count += int'(flips[index]);
    end
    return count <= FlipsCorrected;
  endfunction

  // reference of the assignment, from the counts each output holds at the start of the cycle
  pointer_t [NumOutputs-1:0]                taken_q;
  pointer_t [NumOutputs-1:0]                sent_q;
  pointer_t [NumOutputs-1:0]                level;
  logic     [NumOutputs-1:0][OutCreditsW:0] credits_q;
  logic     [NumOutputs-1:0]                run_q;
  logic     [NumOutputs-1:0][OutLevelW-1:0] fragments_q;
  logic     [NumOutputs-1:0]                pending_q;
  logic                                     active_q;
  logic                                     target_q;
  logic                                     chosen_q;
  logic     [NumOutputs-1:0]                eligible;
  logic     [NumOutputs-1:0]                writing;
  logic     [NumOutputs-1:0]                flush;
  logic                                     choice;
  logic                                     target;

  always_comb begin
    for (int out = 0; out < NumOutputs; out++) begin
      level[out] = taken_q[out] - sent_q[out];
      eligible[out] = enable_in[out] && OutLevelW'(level[out]) <= OutLevelW'(LevelLimit) &&
          credits_q[out] < (OutCreditsW + 1)'(OutCreditsMax) && !run_q[out];
      writing[out] = active_q && target_q == 1'(out);
      flush[out] = pending_q[out] && !enable_in[out] && !writing[out];
    end
    if (&eligible) begin
      choice = level[0] != level[1] ? level[1] < level[0] : !chosen_q;
    end else begin
      choice = !eligible[0];
    end
  end

  assign target = active_q ? target_q : choice;

  // the builder: fragments of one to MaxLength words, each word tagged with its fragment, its
  // place in it, the fragment's length and return kind, and its place in its output's stream
  id_t     next_id_q;
  length_t index_q;
  length_t length_q;
  return_e kind_q;
  logic    waiting_q;
  logic    fresh;
  length_t length_now;
  return_e kind_now;
  tag_t    offered;
  logic    take;
  logic    start;

  assign fresh = index_q == '0 && !waiting_q;
  assign length_now = fresh ? length_in : length_q;
  assign kind_now = fresh ? kind_in : kind_q;

  always_comb begin
    offered.id = next_id_q;
    offered.index = index_q;
    offered.length = length_now;
    offered.kind = 2'(kind_now);
    offered.position = taken_q[target];
    offered.pad = PadW'(4'b1010);
  end

  assign frag.valid = rst_n && (valid_in || waiting_q);
  assign frag.data = StreamW'(offered);
  assign frag.last = tag_last(offered);
  assign frag.kind = kind_now;
  assign take = frag.valid && frag.ready;
  assign start = take && index_q == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      next_id_q <= '0;
      index_q   <= '0;
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= frag.valid && !frag.ready;
      if (frag.valid) begin
        length_q <= length_now;
        kind_q   <= kind_now;
      end
      if (take) begin
        index_q <= frag.last ? '0 : index_q + 1'b1;
        if (frag.last) next_id_q <= next_id_q + 1'b1;
      end
    end
  end

  // the words each output was given
  tag_t given_tag[NumOutputs][Kept];

  tag_t [NumOutputs-1:0] head;
  logic [NumOutputs-1:0] accept;
  logic [NumOutputs-1:0] accept_last;

  always_comb begin
    for (int out = 0; out < NumOutputs; out++) begin
      head[out] = given_tag[out][slot_t'(sent_q[out])];
      accept[out] = tvalid[out] && ready_in[out];
      accept_last[out] = accept[out] && tag_last(head[out]);
    end
  end

  // what every output gives back in this cycle
  logic [ReturnCreditsW-1:0] credits_back;
  logic [   ReturnRunsW-1:0] runs_back;

  always_comb begin
    credits_back = '0;
    runs_back = '0;
    for (int out = 0; out < NumOutputs; out++) begin
      if (flush[out]) begin
        credits_back = credits_back + ReturnCreditsW'(credits_q[out]);
        runs_back = runs_back + ReturnRunsW'(run_q[out]);
      end else if (accept_last[out]) begin
        credits_back = credits_back + ReturnCreditsW'(head[out].kind == 2'(ReturnCredit));
        runs_back = runs_back + ReturnRunsW'(head[out].kind == 2'(ReturnRun));
      end
    end
  end

  // fragment and drop counts, as the counters should show them
  logic [NumOutputs-1:0][CounterW-1:0] done_q;
  logic [NumOutputs-1:0][CounterW-1:0] dropped_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      taken_q     <= '0;
      sent_q      <= '0;
      credits_q   <= '0;
      run_q       <= '0;
      fragments_q <= '0;
      pending_q   <= '0;
      active_q    <= 1'b0;
      chosen_q    <= 1'b1;
      done_q      <= '0;
      dropped_q   <= '0;
    end else begin
      if (take) begin
        active_q <= !frag.last;
        target_q <= target;
      end
      if (start) chosen_q <= choice;

      for (int out = 0; out < NumOutputs; out++) begin
        logic given;
        logic started;
        given   = take && target == 1'(out);
        started = start && choice == 1'(out);

        if (given) begin
          given_tag[out][slot_t'(taken_q[out])] <= offered;
        end
        taken_q[out] <= taken_q[out] + pointer_t'(given);
        sent_q[out] <= sent_q[out] + pointer_t'(accept[out]);
        pending_q[out] <= !enable_in[out] && (cfg.output_flush[out] || (pending_q[out] &&
            !flush[out]));
        credits_q[out] <= credits_q[out] + (OutCreditsW + 1)'(started && kind_now == ReturnCredit) -
            (OutCreditsW + 1)'(accept_last[out] && head[out].kind == 2'(ReturnCredit));
        run_q[out] <= (run_q[out] && !(accept_last[out] && head[out].kind == 2'(ReturnRun))) ||
            (started && kind_now == ReturnRun);
        fragments_q[out] <= fragments_q[out] + OutLevelW'(started) - OutLevelW'(accept_last[out]);
        done_q[out] <= saturate(done_q[out], CounterW'(accept_last[out]));

        // a flush drops all but the word accepted in its cycle
        if (flush[out]) begin
          sent_q[out] <= taken_q[out];
          credits_q[out] <= '0;
          run_q[out] <= 1'b0;
          fragments_q[out] <= '0;
          dropped_q[out] <= saturate(
              dropped_q[out], CounterW'(fragments_q[out]) - CounterW'(accept_last[out])
          );
        end
      end
    end
  end

  sey_output_share #(
      .Depth        (Depth),
      .FragmentWords(FragmentWords)
  ) u_share (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg             (cfg),
      .frag            (frag),
      .ret             (ret),
      .stat            (stat),
      .m_axis_tdata_o  (tdata),
      .m_axis_tvalid_o (tvalid),
      .m_axis_tready_i (ready_in),
      .m_axis_tlast_o  (tlast),
      .fragment_o      (fragment_event),
      .ecc_single_o    (ecc_single),
      .ecc_double_o    (ecc_double),
      .framing_single_o(framing_single),
      .framing_double_o(framing_double),
      .seu_o           (share_seu)
  );

  // the builder stays within the words the harness keeps
  always_comb begin
    assume (length_in != '0 && length_in <= length_t'(MaxLength));
    assume (kind_in != return_e'(2'd3));
    if (Bounded) begin
      assume (!rst_n || !frag.valid || level[target] < pointer_t'(Held));
    end
  end

  // stalls of an output whose ready is high, and words left waiting at a port
  logic [NumOutputs-1:0][        2:0] stall_q;
  logic [NumOutputs-1:0]              hold_q;
  logic [NumOutputs-1:0][StreamW-1:0] held_data_q;
  logic [NumOutputs-1:0]              held_last_q;
  logic [NumOutputs-1:0]              flushed_q;

  always_ff @(posedge clk_i) begin
    for (int out = 0; out < NumOutputs; out++) begin
      if (!rst_n || !ready_in[out] || accept[out] || level[out] == '0) begin
        stall_q[out] <= '0;
      end else if (stall_q[out] != '1) begin
        stall_q[out] <= stall_q[out] + 1'b1;
      end
      hold_q[out] <= rst_n && tvalid[out] && !ready_in[out] && !flush[out];
      held_data_q[out] <= tdata[out];
      held_last_q[out] <= tlast[out];
      flushed_q[out] <= rst_n && flush[out];
    end
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      // the builder waits only while no output is eligible, and never inside a fragment
      assert (frag.ready == (active_q || |eligible));

      for (int out = 0; out < NumOutputs; out++) begin
        // every output sends the words given to it, in order, each once
        if (tvalid[out]) begin
          assert (level[out] != '0);
          assert (tdata[out] == StreamW'(head[out]));
          assert (tlast[out] == tag_last(head[out]));
        end

        // a word offered stays until it is accepted or flushed
        if (hold_q[out]) begin
          assert (tvalid[out] && tdata[out] == held_data_q[out] && tlast[out] == held_last_q[out]);
        end
        if (flushed_q[out]) begin
          assert (!tvalid[out]);
        end

        // what each output holds, as its status shows it
        assert (credits_q[out] <= (OutCreditsW + 1)'(OutCreditsMax));
        assert (stat.level[out] == OutLevelW'(level[out]));
        assert (stat.credits[out] == OutCreditsW'(credits_q[out]));
        assert (stat.run_held[out] == run_q[out]);
        assert (stat.receiving[out] == writing[out]);
        assert (stat.flush_pending[out] == pending_q[out]);
        assert (stat.counter[SentBase+out] == done_q[out]);
        assert (stat.counter[DroppedBase+out] == dropped_q[out]);

        // with ready held high the output drains
        assert (stall_q[out] < 3'(DrainLead));
      end

      // each credit and run entry given back once, when its fragment leaves or is flushed
      assert (ret.credits == credits_back);
      assert (ret.runs == runs_back);

      // the upsets allowed are all corrected
      assert (!ecc_double && !framing_double);
      if (!Upsets) begin
        assert (!ecc_single && !framing_single);
      end
    end
  end

  // Auxiliary invariants. They place every word an output holds: in the macro between its
  // pointers, in the read register, the fetch register, the prefetch slots or the port.
  logic [NumOutputs-1:0] state_invariant;

  for (genvar out = 0; out < NumOutputs; out++) begin : gen_invariant
    localparam int Slots = 3;

    logic     [ OutWordW-1:0] read_word;
    logic     [  StreamW-1:0] read_data;
    logic                     read_single;
    logic                     read_double;
    pointer_t                 write_pointer;
    pointer_t                 read_pointer;
    logic                     issued;
    logic                     fetched;
    logic                     port;
    logic     [    Slots-1:0] slots;
    pointer_t                 slot_position  [Slots];
    pointer_t                 fetch_position;
    logic     [          1:0] distance;
    logic     [          7:0] part;
    tag_t                     port_tag;
    tag_t                     fetch_tag;
    tag_t                     issue_tag;
    stage_t                   port_word;
    stage_t                   fetch_word;
    pointer_t                 issue_position;
    logic     [     Kept-1:0] stored_match;
    logic     [    Slots-1:0] slot_match;
    logic     [OutLevelW-1:0] lasts;
    logic     [OutCreditsW:0] credits;
    logic     [OutLevelW-1:0] runs;

    word_t                    expected_code  [ Kept];

    // the code word of every word kept
    for (genvar entry = 0; entry < Kept; entry++) begin : gen_code
      logic [OutDataCodeW-1:0] code;

      sey_secded_enc #(
          .DataW (StreamW),
          .CheckW(OutDataCheckW)
      ) u_encode (
          .data_i(StreamW'(given_tag[out][entry])),
          .code_o(code)
      );

      assign expected_code[entry] = {tag_framing(given_tag[out][entry]), code};
    end

    assign read_word = u_share.gen_output[out].u_fifo.read_word;
    assign port_word = u_share.gen_output[out].u_fifo.port_q;
    assign fetch_word = u_share.gen_output[out].u_fifo.incoming;
    assign port_tag = given_tag[out][slot_t'(sent_q[out])];
    assign fetch_tag = given_tag[out][slot_t'(fetch_position)];
    assign issue_tag = given_tag[out][slot_t'(issue_position)];
    assign write_pointer = u_share.gen_output[out].u_fifo.pointers_q.write;
    assign read_pointer = u_share.gen_output[out].u_fifo.pointers_q.read;
    assign issued = u_share.gen_output[out].u_fifo.valid_q.issued;
    assign fetched = u_share.gen_output[out].u_fifo.valid_q.fetched;
    assign port = u_share.gen_output[out].u_fifo.valid_q.port;
    assign slots = u_share.gen_output[out].u_fifo.valid_q.slots;

    sey_secded_dec #(
        .DataW (StreamW),
        .CheckW(OutDataCheckW)
    ) u_decode (
        .code_i  (read_word[OutDataCodeW-1:0]),
        .data_o  (read_data),
        .single_o(read_single),
        .double_o(read_double)
    );

    always_comb begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_position[slot] = sent_q[out] + pointer_t'(port) + pointer_t'(slot);
        slot_match[slot] = !slots[slot] || (
            u_share.gen_output[out].u_fifo.slot_q[slot].data ==
            StreamW'(given_tag[out][slot_t'(slot_position[slot])]) &&
            !u_share.gen_output[out].u_fifo.slot_q[slot].data_double &&
            framing_near(
          u_share.gen_output[out].u_fifo.slot_q[slot].framing,
          given_tag[out][slot_t'(slot_position[slot])]
        ));
      end
      fetch_position = sent_q[out] + pointer_t'(port) + pointer_t'(slots[0]) +
          pointer_t'(slots[1]) + pointer_t'(slots[2]);
      issue_position = fetch_position + pointer_t'(fetched);

      // cycles until the oldest word reaches the port
      if (port) begin
        distance = 2'd0;
      end else if (slots[0] || fetched) begin
        distance = 2'd1;
      end else if (issued) begin
        distance = 2'd2;
      end else begin
        distance = 2'd3;
      end

      // the macro holds the code word of every word between the pointers
      for (int entry = 0; entry < Kept; entry++) begin
        logic [KeptW-1:0] offset;
        offset = slot_t'(entry) - slot_t'(read_pointer);
        stored_match[entry] = pointer_t'(offset) >= write_pointer - read_pointer || {
            u_share.gen_output[out].u_fifo.u_ram.gen_narrow[0].u_macro.u_core.memory[entry],
            u_share.gen_output[out].u_fifo.u_ram.gen_wide[0].u_macro.u_core.memory[entry]
        } == expected_code[entry];
      end

      // fragments, credits and run entries held, from the last words still held
      lasts = OutLevelW'(writing[out]);
      credits = (OutCreditsW + 1)'(writing[out] && kind_q == ReturnCredit);
      runs = OutLevelW'(writing[out] && kind_q == ReturnRun);
      for (int entry = 0; entry < Kept; entry++) begin
        if (pointer_t'(entry) < level[out] && tag_last(
                given_tag[out][slot_t'(sent_q[out]+pointer_t'(entry))]
            )) begin
          lasts = lasts + 1'b1;
          if (given_tag[out][slot_t'(sent_q[out]+pointer_t'(entry))].kind == 2'(ReturnCredit)) begin
            credits = credits + 1'b1;
          end
          if (given_tag[out][slot_t'(sent_q[out]+pointer_t'(entry))].kind == 2'(ReturnRun)) begin
            runs = runs + 1'b1;
          end
        end
      end
    end

    // pointers, pipeline shape and the drain
    assign part[0] = write_pointer == taken_q[out] &&
        read_pointer == issue_position + pointer_t'(issued) &&
        write_pointer - read_pointer <= level[out] && level[out] <= pointer_t'(Held) &&
        (!slots[1] || slots[0]) && (!slots[2] || slots[1]) &&
        3'(issued) + 3'(fetched) + 3'(port) + 3'(slots[0]) + 3'(slots[1]) + 3'(slots[2]) <=
        3'(Slots + 1);
    assign part[1] = level[out] == '0 || 3'(stall_q[out]) + 3'(distance) <= 3'(DrainLead - 1);

    // every word in flight and in the macro
    assign part[2] = !port || (port_word.data == StreamW'(port_tag) && !port_word.data_double &&
                               framing_near(
        port_word.framing, port_tag
    ));
    assign part[3] = &slot_match;
    assign part[4] = !fetched || (fetch_word.data == StreamW'(fetch_tag) &&
                                  !fetch_word.data_double &&
                                  framing_near(
        fetch_word.framing, fetch_tag
    ));
    assign part[5] = !issued || (read_data == StreamW'(issue_tag) && !read_double && framing_near(
        read_word[OutWordW-1-:FramingW], issue_tag
    ));
    assign part[6] = &stored_match;

    // fragments, credits and run entries held
    assign part[7] = fragments_q[out] == lasts && credits_q[out] == credits &&
        OutLevelW'(run_q[out]) == runs && u_share.held_q[out].fragments == fragments_q[out];

    assign state_invariant[out] = &part;
  end

  always @(posedge clk_i) begin
    if (rst_n) begin
      assert (&state_invariant);
      assert (u_share.progress_q.active == active_q);
      assert (!active_q || u_share.progress_q.output_index == target_q);
      assert (u_share.chosen_q == chosen_q);
      assert (active_q == (index_q != '0));
      assert (!waiting_q || index_q == '0);
      assert (!(active_q || waiting_q) ||
              (index_q < length_q && length_q <= length_t'(MaxLength) &&
               kind_q != return_e'(2'd3)));
    end
  end

  // Upsets: at most one flipped bit in the data code of a word and at most two in its framing
  // field. The data code fills the 32-bit macro and bits 6:0 of the 16-bit one, the framing field
  // bits 15:7.
  localparam int NarrowDataBits = OutDataCodeW - 32;

`ifndef VERILATOR
  for (genvar out = 0; out < NumOutputs; out++) begin : gen_upsets
    logic       wide_a;
    logic       wide_b;
    logic       narrow_a;
    logic       narrow_b;
    logic [3:0] index_a;
    logic [3:0] index_b;
    logic [2:0] data_flips;

    assign wide_a = u_share.gen_output[out].u_fifo.u_ram.gen_wide[0].u_macro.u_core.flip_a;
    assign wide_b = u_share.gen_output[out].u_fifo.u_ram.gen_wide[0].u_macro.u_core.flip_b;
    assign narrow_a = u_share.gen_output[out].u_fifo.u_ram.gen_narrow[0].u_macro.u_core.flip_a;
    assign narrow_b = u_share.gen_output[out].u_fifo.u_ram.gen_narrow[0].u_macro.u_core.flip_b;
    assign index_a = u_share.gen_output[out].u_fifo.u_ram.gen_narrow[0].u_macro.u_core.flip_index_a;
    assign index_b = u_share.gen_output[out].u_fifo.u_ram.gen_narrow[0].u_macro.u_core.flip_index_b;
    assign data_flips = 3'(wide_a) + 3'(narrow_a && index_a < 4'(NarrowDataBits)) +
        3'(narrow_b && index_b < 4'(NarrowDataBits));

    always_comb begin
      assume (!wide_b);
      if (Upsets) begin
        assume (data_flips <= 3'd1);
      end else begin
        assume (!wide_a && !narrow_a && !narrow_b);
      end
    end
  end
`endif

  // Steered runs fill output 0 with one-word fragments that each hold a credit while its ready is
  // low, until it reaches the credit limit. After that it may be disabled and flushed. That
  // shortens the search for the deep cases of the credit limit and the flush.
  if (Steer) begin : gen_steer
    always_comb begin
      assume (valid_in && length_in == length_t'(1) && kind_in == ReturnCredit && !ready_in[0]);
      if (credits_q[0] < (OutCreditsW + 1)'(OutCreditsMax)) begin
        assume (enable_in[0] && !flush_in[0]);
      end
    end
  end

  // reachability of the cases the assertions are about
  localparam int Reaches = 12;

  logic [Reaches-1:0] reach;
  logic               alternated_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      alternated_q <= 1'b0;
    end else if (start && choice != chosen_q) begin
      alternated_q <= 1'b1;
    end
  end

  // an output at its credit limit passed over, and the builder held while both are enabled
  assign reach[0] = credits_q[0] == (OutCreditsW + 1)'(OutCreditsMax) && enable_in[0] && start;
  assign reach[1] = frag.valid && !frag.ready && enable_in == '1;
  // both outputs return in one cycle
  assign reach[2] = accept_last == '1 && ret.credits == ReturnCreditsW'(2);
  // a flush that returns every credit of an output at its limit
  assign reach[3] = flush[0] && credits_q[0] == (OutCreditsW + 1)'(OutCreditsMax);
  // a run entry held by each output
  assign reach[4] = run_q == '1;
  // a tie broken by the output chosen last, and fragments alternating
  assign reach[5] = start && &eligible && level[0] == level[1] && level[0] != '0;
  assign reach[6] = alternated_q && accept_last[1] && accept_last[0];
  // a framing field corrected at a port
  assign reach[7] = framing_single;
  // a fragment finished on an output that was disabled
  assign reach[8] = accept_last[0] && !enable_in[0] && fragments_q[0] > OutLevelW'(1);
  // a flush that drops a fragment partly sent
  assign reach[9] = flush[1] && level[1] != '0 && head[1].index != '0;
  // an output passed over for want of room alone, and a full FIFO
  assign reach[10] = start && choice && enable_in[0] &&
      credits_q[0] < (OutCreditsW + 1)'(OutCreditsMax) && !run_q[0] &&
      OutLevelW'(level[0]) > OutLevelW'(LevelLimit);
  assign reach[11] = level[0] == pointer_t'(Depth);

  always @(posedge clk_i) begin
    if (rst_n) begin
      if (CoverMask[0]) cover (reach[0]);
      if (CoverMask[1]) cover (reach[1]);
      if (CoverMask[2]) cover (reach[2]);
      if (CoverMask[3]) cover (reach[3]);
      if (CoverMask[4]) cover (reach[4]);
      if (CoverMask[5]) cover (reach[5]);
      if (CoverMask[6]) cover (reach[6]);
      if (CoverMask[7]) cover (reach[7]);
      if (CoverMask[8]) cover (reach[8]);
      if (CoverMask[9]) cover (reach[9]);
      if (CoverMask[10]) cover (reach[10]);
      if (CoverMask[11]) cover (reach[11]);
    end
  end

`ifdef VERILATOR
  // the same properties as concurrent assertions, for simulation
  builder_waits :
  assert property (@(posedge clk_i) disable iff (!rst_n) frag.ready == (active_q || |eligible));
  returned_credits :
  assert property (@(posedge clk_i) disable iff (!rst_n) ret.credits == credits_back);
  returned_runs :
  assert property (@(posedge clk_i) disable iff (!rst_n) ret.runs == runs_back);
  upsets_corrected :
  assert property (@(posedge clk_i) disable iff (!rst_n) !ecc_double && !framing_double);
  upsets_absent :
  assert property (@(posedge clk_i) disable iff (!rst_n) Upsets || (!ecc_single && !framing_single));
  share_state :
  assert property (@(posedge clk_i) disable iff (!rst_n) &state_invariant);
  share_progress :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      u_share.progress_q.active == active_q &&
      (!active_q || u_share.progress_q.output_index == target_q));
  share_chosen :
  assert property (@(posedge clk_i) disable iff (!rst_n) u_share.chosen_q == chosen_q);
  builder_state :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      active_q == (index_q != '0) && (!waiting_q || index_q == '0) &&
      (!(active_q || waiting_q) || (index_q < length_q && length_q <= length_t'(MaxLength) &&
                                     kind_q != return_e'(2'd3))));

  for (genvar out = 0; out < NumOutputs; out++) begin : gen_output_properties
    word_held :
    assert property (@(posedge clk_i) disable iff (!rst_n) tvalid[out] |-> level[out] != '0);
    word_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        tvalid[out] |-> tdata[out] == StreamW'(head[out]));
    word_last :
    assert property (@(posedge clk_i) disable iff (!rst_n) tvalid[out] |-> tlast[out] == tag_last(
        head[out]
    ));
    word_stays :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        hold_q[out] |-> tvalid[out] && tdata[out] == held_data_q[out] &&
        tlast[out] == held_last_q[out]);
    flush_drops_valid :
    assert property (@(posedge clk_i) disable iff (!rst_n) flushed_q[out] |-> !tvalid[out]);
    credit_limit :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        credits_q[out] <= (OutCreditsW + 1)'(OutCreditsMax));
    status_counts :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        stat.level[out] == OutLevelW'(level[out]) &&
        stat.credits[out] == OutCreditsW'(credits_q[out]) && stat.run_held[out] == run_q[out] &&
        stat.receiving[out] == writing[out] && stat.flush_pending[out] == pending_q[out]);
    counters :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        stat.counter[SentBase+out] == done_q[out] &&
        stat.counter[DroppedBase+out] == dropped_q[out]);
    drains :
    assert property (@(posedge clk_i) disable iff (!rst_n) stall_q[out] < 3'(DrainLead));
  end

  for (genvar index = 0; index < Reaches; index++) begin : gen_reach
    if (CoverMask[index]) begin : gen_cover
      cover property (@(posedge clk_i) disable iff (!rst_n) reach[index]);
    end
  end
`endif

endmodule
