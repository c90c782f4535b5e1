module sey_latency_buffer_chk
  import sey_pkg::*;
#(
    parameter int RowStrobeAfterXing = 1
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            xing_i,
    input logic                            in_strobe_i,
    input logic                            in_discontinuity_i,
    input aligned_row_t                    in_row_i,
    input logic         [LatencyAddrW-1:0] cfg_depth_i,
    input logic                            ram_req_i,
    input logic                            ram_we_i,
    input logic         [LatencyAddrW-1:0] written_i,
    input aligned_row_t                    row_i,
    input logic                            row_strobe_i,
    input logic                            row_stale_i,
    input logic                            ecc_single_i,
    input logic                            ecc_double_i
);

  localparam int Slots = 4;
  localparam int IndexW = 16;
  localparam int TagW = 8;
  localparam int PickW = 3;
  localparam int CountW = LatencyAddrW + 1;
  localparam logic [TagW-1:0] TagPoly = 8'h07;

  typedef logic [IndexW-1:0] index_t;
  typedef logic [NumLinks-1:0][TagW-1:0] tag_t;

  typedef struct packed {
    logic   valid;
    index_t index;
    tag_t   tag;
  } slot_t;

  // CRC-8 of one link word
  function automatic logic [TagW-1:0] word_tag(aligned_word_t word);
    logic [AlignedW-1:0] data;
    logic [    TagW-1:0] crc;
    data = word;
    crc  = '0;
    for (int position = AlignedW - 1; position >= 0; position--) begin
      crc = {crc[TagW-2:0], 1'b0} ^ ((crc[TagW-1] ^ data[position]) ? TagPoly : '0);
    end
    return crc;
  endfunction

  function automatic tag_t row_tag(aligned_row_t row);
    tag_t tag;
    for (int link = 0; link < NumLinks; link++) begin
      tag[link] = word_tag(row[link]);
    end
    return tag;
  endfunction

  logic ram_write;
  logic ram_read;
  logic started_q;
  logic all_errored_zero;

  assign ram_write = ram_req_i && ram_we_i;
  assign ram_read  = ram_req_i && !ram_we_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= started_q | in_strobe_i;
    end
  end

  always_comb begin
    all_errored_zero = 1'b1;
    for (int link = 0; link < NumLinks; link++) begin
      all_errored_zero &= row_i[link].status == StatusErrored && row_i[link].stub == '0;
    end
  end

  // scoreboard, counted from the input row strobes
  logic   [ LatencyAddrW-1:0] depth;
  logic   [ LatencyAddrW-1:0] depth_before_q;
  logic                       depth_before_known_q;
  logic                       depth_steady;
  index_t                     rows_q;
  index_t                     expected_index;
  logic   [       CountW-1:0] since_q;
  logic                       stale_expected;
  logic                       stale_known;
  logic   [        PickW-1:0] pick_q;
  slot_t  [        Slots-1:0] slot_q;
  logic   [        Slots-1:0] due;
  logic   [        Slots-1:0] passed;
  logic   [        Slots-1:0] matched;
  logic                       free;
  logic   [$clog2(Slots)-1:0] free_slot;
  tag_t                       presented_tag;

  assign depth = cfg_depth_i < LatencyAddrW'(DepthMin) ? LatencyAddrW'(DepthMin) : cfg_depth_i;
  // The read of a row and its stale test fall in different crossings, so a row is checked only
  // when the depth has held since the previous row strobe.
  assign depth_steady = depth_before_known_q && depth_before_q == depth;

  // row n is presented after the write of row n + D - 1
  assign expected_index = rows_q - index_t'(depth);

  // fewer than DepthMin rows written is stale at any depth
  assign stale_known = depth_steady || since_q < CountW'(DepthMin);
  assign stale_expected = since_q < CountW'(depth);

  assign presented_tag = row_tag(row_i);

  always_comb begin
    free      = 1'b0;
    free_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (!slot_q[slot].valid) begin
        free      = 1'b1;
        free_slot = ($clog2(Slots))'(slot);
      end
    end
    for (int slot = 0; slot < Slots; slot++) begin
      due[slot] = slot_q[slot].valid && slot_q[slot].index == expected_index;
      passed[slot] = slot_q[slot].valid && (rows_q - slot_q[slot].index) > index_t'(depth);
      matched[slot] = 1'b1;
      for (int link = 0; link < NumLinks; link++) begin
        if (presented_tag[link] != slot_q[slot].tag[link] &&
            !(ecc_double_i && row_i[link].status == StatusErrored)) begin
          matched[slot] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rows_q               <= '0;
      since_q              <= '0;
      pick_q               <= '0;
      depth_before_q       <= '0;
      depth_before_known_q <= 1'b0;
      slot_q               <= '0;
    end else begin
      if (in_strobe_i) begin
        rows_q <= rows_q + 1'b1;
        if (in_discontinuity_i) begin
          since_q <= CountW'(1);
        end else if (since_q <= CountW'(DepthMax)) begin
          since_q <= since_q + 1'b1;
        end
      end
      if (row_strobe_i) begin
        depth_before_q       <= depth;
        depth_before_known_q <= 1'b1;
        for (int slot = 0; slot < Slots; slot++) begin
          if (due[slot] || passed[slot]) begin
            slot_q[slot].valid <= 1'b0;
          end
        end
      end

      // sample rows whose index matches a rotating pick
      if (in_strobe_i && free && rows_q[PickW-1:0] == pick_q) begin
        slot_q[free_slot] <= '{valid: 1'b1, index: rows_q, tag: row_tag(in_row_i)};
        pick_q            <= pick_q + 1'b1;
      end
    end
  end

  // rows arrive in the crossing strobe cycle, one in every crossing once they have started
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_strobe_i |-> xing_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q && xing_i |-> in_strobe_i);

  // one read with the row and one write in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_read == in_strobe_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_write == $past(
      in_strobe_i && rst_ni
  ));

  // the row is written in the cycle after its strobe, so it must still be there
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_strobe_i |=> $stable(in_row_i));

  // a sampled row comes back D rows later as written
  sampled_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_strobe_i && depth_steady && !stale_expected && |due |-> (due & ~matched) == '0)
  else $error("latency buffer: row %0d presented unlike its write", expected_index);

  // stale exactly while fewer than D rows have been written since reset or discontinuity
  stale_row_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_strobe_i && stale_known |-> row_stale_i == stale_expected)
  else
    $error(
        "latency buffer: stale flag %0b with %0d rows written at depth %0d",
        row_stale_i,
        since_q,
        depth
    );

  // fixed strobe position in the crossing
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_strobe_i |-> $past(
      xing_i, RowStrobeAfterXing
  ));

  // stale rows carry no data
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_strobe_i && row_stale_i |->
                   all_errored_zero);

  // memory events only for a row that is not stale, with its strobe
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_single_i || ecc_double_i |->
                   row_strobe_i && !row_stale_i);

  // the written count only grows, until a discontinuity restarts it
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && !$past(
      in_strobe_i && in_discontinuity_i
  ) |-> written_i >= $past(
      written_i
  ));

  // coverage
  sampled_row_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      row_strobe_i && depth_steady && !stale_expected && |due);

  sampled_row_double_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      row_strobe_i && depth_steady && !stale_expected && |due && ecc_double_i);

  stale_after_discontinuity_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      row_strobe_i && row_stale_i && since_q >= CountW'(DepthMin));

endmodule
