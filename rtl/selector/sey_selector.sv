module sey_selector
  import sey_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
           sey_aligned_if.dst                 aligned,
           sey_coord_if.selector              coord,
    output logic                 [FrameW-1:0] frame_o,
    output logic                              strobe_o
);

  localparam int StrobeDelay = 1;
  localparam int RankW = $clog2(NumLinks);

  logic  [   NumLinks-1:0]               competes;
  logic  [   NumLinks-1:0][QualityW-1:0] quality;
  logic  [   NumLinks-1:0][   RankW-1:0] rank;
  logic  [   NumSlots-1:0][NumLinks-1:0] select;
  logic  [   NumSlots-1:0]               filled;
  logic  [   NumSlots-1:0][LinkIdxW-1:0] chosen_link;
  stub_t [   NumSlots-1:0]               chosen_stub;
  logic  [   NumSlots-1:0][  AngleW-1:0] chosen_angle;
  logic  [   NumSlots-1:0]               chosen_convert;
  slot_t [   NumSlots-1:0]               frame_d;
  slot_t [   NumSlots-1:0]               frame_q;
  logic  [StrobeDelay-1:0]               strobe_q;

  // candidates
  for (genvar link = 0; link < NumLinks; link++) begin : gen_candidate
    assign competes[link] = aligned.row[link].status == StatusValid;
    assign quality[link]  = stub_quality(aligned.row[link].stub);
  end

  // rank of every link: the number of candidates that beat it
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      rank[link] = '0;
      for (int other = 0; other < NumLinks; other++) begin
        if (other < link) begin
          rank[link] += RankW'(competes[other] && quality[other] >= quality[link]);
        end else if (other > link) begin
          rank[link] += RankW'(competes[other] && quality[other] > quality[link]);
        end
      end
    end
  end

  // one-hot link choice per slot
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      for (int link = 0; link < NumLinks; link++) begin
        select[slot][link] = competes[link] && rank[link] == RankW'(slot);
      end
    end
  end

  // slot multiplexer
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      filled[slot]      = |select[slot];
      chosen_link[slot] = '0;
      chosen_stub[slot] = '0;
      for (int link = 0; link < NumLinks; link++) begin
        chosen_link[slot] |= {LinkIdxW{select[slot][link]}} & LinkIdxW'(link);
        chosen_stub[slot] |= {StubW{select[slot][link]}} & aligned.row[link].stub;
      end
    end
  end

  // The angle leaves the table decode late in the cycle, so it takes its own AND-OR through the
  // slot's one-hot select and meets the stub only in the last mux.
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      chosen_angle[slot]   = '0;
      chosen_convert[slot] = 1'b0;
      for (int link = 0; link < NumLinks; link++) begin
        chosen_angle[slot] |= {AngleW{select[slot][link]}} & coord.angle[link];
        chosen_convert[slot] |= select[slot][link] & coord.convert[link];
      end
    end
  end

  // slot format, an empty slot stays all zero
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      frame_d[slot].valid = filled[slot];
      frame_d[slot].link  = chosen_link[slot];
      if (chosen_convert[slot]) begin
        frame_d[slot].stub = stub_converted(chosen_stub[slot], chosen_angle[slot]);
      end else begin
        frame_d[slot].stub = stub_raw(chosen_stub[slot]) & {StubW{filled[slot]}};
      end
    end
  end

  // output register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frame_q  <= '0;
      strobe_q <= '0;
    end else begin
      strobe_q <= StrobeDelay'({strobe_q, aligned.strobe});
      if (aligned.strobe) begin
        frame_q <= frame_d;
      end
    end
  end

  assign frame_o  = frame_q;
  assign strobe_o = strobe_q[StrobeDelay-1];

endmodule
