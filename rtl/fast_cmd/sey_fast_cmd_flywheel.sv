module sey_fast_cmd_flywheel (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic strobe_i,
    output logic sample_o,
    output logic xing_o,
    output logic xing_next_o,
    output logic phase_o,
    output logic first_phase1_o,
    output logic crossing_end_o,
    output logic stretch_o,
    output logic rephase_o,
    output logic missing_o,
    output logic misplaced_o,
    output logic seu_o
);

  localparam int RephaseCount = 4;
  localparam int MisplacedW = $clog2(RephaseCount);

  typedef enum logic [2:0] {
    StAcquire = 3'd0,
    StAlign   = 3'd1,
    StPhase0  = 3'd2,
    StPhase1  = 3'd3,
    StStretch = 3'd4
  } state_e;

  typedef struct packed {
    state_e                state;
    logic                  seen_phase0;
    logic [MisplacedW-1:0] misplaced;
  } flywheel_t;

  flywheel_t current;
  flywheel_t next;
  logic      off_phase;

  // a strobe in any cycle other than an expected phase 0 is off phase; the
  // cycles before the first strobe after reset count as nothing
  assign off_phase = strobe_i && (current.state == StAlign || current.state == StPhase1 ||
                                  current.state == StStretch);

  always_comb begin
    next = current;
    stretch_o = 1'b0;

    case (current.state)
      StAcquire: begin
        if (strobe_i) begin
          next.state = StAlign;
        end
      end

      StAlign: begin
        next.state = StPhase0;
      end

      StPhase0: begin
        next.state = StPhase1;
        next.seen_phase0 = strobe_i;
      end

      StPhase1: begin
        next.state = StPhase0;
        if (strobe_i && !current.seen_phase0) begin
          if (current.misplaced == MisplacedW'(RephaseCount - 1)) begin
            next.state = StStretch;
            next.misplaced = '0;
            stretch_o = 1'b1;
          end else begin
            next.misplaced = current.misplaced + 1'b1;
          end
        end else begin
          next.misplaced = '0;
        end
      end

      StStretch: begin
        next.state = StPhase0;
      end

      default: begin
        next.state = StAcquire;
      end
    endcase
  end

  sey_tmr_reg #(
      .Width     ($bits(flywheel_t)),
      .ResetValue({StAcquire, 1'b0, MisplacedW'(0)})
  ) u_state (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (next),
      .q_o       (current),
      .mismatch_o(seu_o)
  );

  // Phase 1 is the last cycle of a crossing, where register writes land, so the middle cycle
  // of a stretched crossing is neither phase 0 nor phase 1.
  assign xing_o = current.state == StPhase0;
  assign xing_next_o = next.state == StPhase0;
  assign phase_o = !xing_o && !stretch_o;
  assign first_phase1_o = current.state == StPhase1;
  assign crossing_end_o = (current.state == StPhase1 && !stretch_o) || current.state == StStretch;
  assign rephase_o = current.state == StStretch;
  assign sample_o = xing_o && strobe_i;
  assign missing_o = xing_o && !strobe_i;
  assign misplaced_o = off_phase;

endmodule
