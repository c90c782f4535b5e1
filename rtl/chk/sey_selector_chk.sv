module sey_selector_chk
  import sey_pkg::*;
#(
    parameter int StrobeDelay = 1
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input aligned_row_t                            row_i,
    input logic                                    strobe_i,
    input logic         [NumLinks-1:0][AngleW-1:0] angle_i,
    input logic         [NumLinks-1:0]             convert_i,
    input logic         [  FrameW-1:0]             frame_i,
    input logic                                    frame_strobe_i
);

  slot_t        [NumSlots-1:0]               slot;
  aligned_row_t                              row_q;
  logic         [NumLinks-1:0][  AngleW-1:0] angle_q;
  logic         [NumLinks-1:0]               convert_q;
  stub_t        [NumSlots-1:0]               row_stub;
  stub_t        [NumSlots-1:0]               slot_stub;
  logic         [NumSlots-1:0][QualityW-1:0] slot_quality;
  logic         [NumLinks-1:0]               candidate;
  logic         [NumLinks-1:0]               in_frame;
  logic         [NumLinks-1:0]               beaten_by_last;
  logic         [NumSlots-1:0]               slot_ordered;
  logic         [NumSlots-1:0]               slot_matches;
  logic         [NumSlots-1:0]               slot_clean;
  int                                        candidates;
  int                                        filled;

  assign slot = frame_i;

  // row, angles and enables captured at the row strobe
  always_ff @(posedge clk_i) begin
    if (strobe_i) begin
      row_q     <= row_i;
      angle_q   <= angle_i;
      convert_q <= convert_i;
    end
  end

  // Expected slot stub, written out from the slot formats: a converted stub is
  // {0, BC0, quality, angle, payload 13:0} and a raw one has bit 31 forced to 1.
  always_comb begin
    for (int index = 0; index < NumSlots; index++) begin
      row_stub[index] = row_q[slot[index].link].stub;
      if (convert_q[slot[index].link]) begin
        slot_stub[index] = {
          1'b0,
          row_stub[index][30],
          row_stub[index][26:23],
          angle_q[slot[index].link],
          row_stub[index][13:0]
        };
      end else begin
        slot_stub[index] = {1'b1, row_stub[index][30:0]};
      end
      slot_quality[index] = row_stub[index][26:23];
    end
  end

  always_comb begin
    candidates = 0;
    filled     = 0;
    for (int link = 0; link < NumLinks; link++) begin
      candidate[link] = row_q[link].status == StatusValid;
      candidates += int'(candidate[link]);
      in_frame[link] = 1'b0;
      for (int index = 0; index < NumSlots; index++) begin
        in_frame[link] |= slot[index].valid && slot[index].link == LinkIdxW'(link);
      end
      beaten_by_last[link] = slot[NumSlots-1].valid &&
          (slot_quality[NumSlots-1] > stub_quality(row_q[link].stub) ||
           (slot_quality[NumSlots-1] == stub_quality(row_q[link].stub) &&
            slot[NumSlots-1].link < LinkIdxW'(link)));
    end
    for (int index = 0; index < NumSlots; index++) begin
      filled += int'(slot[index].valid);
      slot_clean[index] = slot[index].valid || slot[index] == '0;
      slot_matches[index] = !slot[index].valid ||
          (candidate[slot[index].link] && slot_stub[index] == slot[index].stub);
      if (index == NumSlots - 1) begin
        slot_ordered[index] = 1'b1;
      end else begin
        slot_ordered[index] = !slot[index+1].valid ||
            (slot[index].valid &&
             (slot_quality[index] > slot_quality[index+1] ||
              (slot_quality[index] == slot_quality[index+1] &&
               slot[index].link < slot[index+1].link)));
      end
    end
  end

  // constant latency
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_strobe_i == $past(
      strobe_i && rst_ni, StrobeDelay
  ));

  // frame holds between strobes
  assert property (@(posedge clk_i) disable iff (!rst_ni) !frame_strobe_i |-> $stable(frame_i));

  // empty slots are all zero
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_strobe_i |-> &slot_clean);

  // sorted by quality, ties to the lower link, filled best first
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_strobe_i |-> &slot_ordered);

  // every slot is a valid word of its row, converted when its link's conversion is on
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_strobe_i |-> &slot_matches);

  // as many slots as candidates, and no candidate left out beats the last slot
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_strobe_i |->
                   filled == (candidates < NumSlots ? candidates : NumSlots));
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_strobe_i |->
                   &(~candidate | in_frame | beaten_by_last));

  // reset clears the valid bits and the strobe
  assert property (@(posedge clk_i) !rst_ni |=> !frame_strobe_i && !slot[0].valid &&
                   !slot[1].valid && !slot[2].valid && !slot[3].valid);

endmodule
