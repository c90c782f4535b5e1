module sey_fast_cmd_chk
  import sey_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input logic            strobe_i,
    input logic            phase_i,
    input logic            xing_i,
    input logic [ BxW-1:0] orbit_i,
    input logic [ BxW-1:0] bx_i,
    input logic [EvtW-1:0] evt_i,
    input logic [RestartsW-1:0] restarts_i,
    input logic            l1a_i,
    input logic            bc0_i,
    input logic            bcr_i,
    input logic            ecr_i,
    input logic            resync_i,
    input logic            test_pulse_i,
    input logic            rephase_i,
    input logic            apply_shadow_i,
    input logic            single_error_i,
    input logic            double_error_i,
    input logic            unused_code_i,
    input logic            missing_i,
    input logic            misplaced_i,
    input logic            bc0_mismatch_i
);

  logic coded;
  logic any_pulse;

  assign coded = bc0_i || bcr_i || ecr_i || resync_i || test_pulse_i;
  assign any_pulse = coded || l1a_i;

  // crossing shape
  a_phase_xing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xing_i |-> !phase_i);

  a_no_phase_before_stretch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rephase_i |-> !$past(phase_i));

  a_no_phase_then_stretch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !phase_i && !xing_i |-> $past(
      xing_i
  ) ##1 rephase_i);

  a_rephase_phase1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rephase_i |-> phase_i);

  a_never_shortened :
  assert property (@(posedge clk_i) disable iff (!rst_ni) xing_i |=> !xing_i);

  a_rephase_third_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rephase_i |-> !$past(
      xing_i
  ) && $past(
      xing_i, 2
  ));

  a_rephase_then_xing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rephase_i |=> xing_i);

  // command pulses in the cycle after a phase 0
  a_pulse_after_xing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_pulse |-> $past(xing_i));

  a_one_pulse_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_pulse |=> !any_pulse);

  a_one_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {bc0_i, bcr_i, ecr_i, resync_i, test_pulse_i}
  ));

  a_code_sampled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_pulse |-> $past(strobe_i));

  a_no_pulse_on_double :
  assert property (@(posedge clk_i) disable iff (!rst_ni) double_error_i |-> !any_pulse);

  a_decode_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(single_error_i && double_error_i));

  // counters
  a_bx_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bx_i != BxUnknown);

  a_bx_moves_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      bx_i
  ) |-> xing_i || ($past(
      xing_i
  ) && bx_i == '0));

  a_bcr_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bcr_i |-> bx_i == '0);

  a_evt_moves :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      evt_i
  ) |-> $past(
      l1a_i
  ) || evt_i == '0);

  a_evt_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l1a_i |=> evt_i == $past(evt_i) + 1'b1);

  a_reset_clears_evt :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecr_i || resync_i |-> evt_i == '0);

  // restart count steps exactly with the pulses that clear the event counter
  a_restarts_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ecr_i || resync_i |-> restarts_i == $past(
      restarts_i
  ) + 1'b1);

  a_restarts_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      restarts_i
  ) |-> ecr_i || resync_i);

  // own crossing counter, wrapping with the orbit length of the crossing that ends
  // A crossing lasts two or three cycles. A longer gap means an upset beyond the voters lost the
  // phase, so the count is left unchecked until the next counter reset.
  logic [BxW-1:0] orbit_last_q;
  logic [BxW-1:0] count_q;
  logic [BxW-1:0] count;
  logic           counting_q;
  logic           known_q;
  logic           known;
  logic [    1:0] gap_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      orbit_last_q <= BxW'(OrbitMin - 1);
      count_q      <= '0;
      counting_q   <= 1'b0;
      known_q      <= 1'b1;
      gap_q        <= '0;
    end else begin
      orbit_last_q <= (orbit_i < BxW'(OrbitMin)) ? BxW'(OrbitMin - 1) : orbit_i - 1'b1;
      if (xing_i) begin
        counting_q <= 1'b1;
        count_q    <= (!counting_q || count_q >= orbit_last_q) ? '0 : count_q + 1'b1;
        gap_q      <= '0;
      end else begin
        if (bcr_i) begin
          count_q <= '0;
          known_q <= 1'b1;
        end
        if (gap_q != '1) begin
          gap_q <= gap_q + 1'b1;
        end
        if (gap_q == 2'd2 && counting_q) begin
          known_q <= 1'b0;
        end
      end
    end
  end

  // the counter reset acts in the command cycle of its own crossing
  assign count = bcr_i ? '0 : count_q;
  assign known = known_q || bcr_i;

  a_bx_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(xing_i) && known |-> bx_i == count);

  a_bc0_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      known |-> bc0_mismatch_i == (bc0_i && count != '0));

  // shadow apply in the last cycle of a crossing
  a_apply_last_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_shadow_i |=> xing_i);

  a_apply_not_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_shadow_i |-> !xing_i);

  // nothing runs through reset
  a_reset_quiet :
  assert property (@(posedge clk_i)
      !rst_ni |=> !xing_i && !any_pulse && !rephase_i && !apply_shadow_i);

  a_reset_flags :
  assert property (@(posedge clk_i)
      !rst_ni |=> !single_error_i && !double_error_i && !unused_code_i && !missing_i &&
      !misplaced_i);

  // coverage
  c_rephase :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rephase_i);

  c_apply :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apply_shadow_i);

  c_l1a_with_resync :
  cover property (@(posedge clk_i) disable iff (!rst_ni) l1a_i && resync_i);

  c_bc0_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bc0_mismatch_i);

endmodule
