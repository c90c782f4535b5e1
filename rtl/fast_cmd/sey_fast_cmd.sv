module sey_fast_cmd
  import sey_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic             [FcmdW-1:0] fcmd_i,
    input  logic                         fcmd_strobe_i,
           sey_cfg_if.unit               cfg,
           sey_timing_if.src             timing,
    output logic                         single_error_o,
    output logic                         double_error_o,
    output logic                         unused_code_o,
    output logic                         strobe_missing_o,
    output logic                         strobe_misplaced_o,
    output logic                         bc0_mismatch_o,
    output logic                         seu_o
);

  typedef struct packed {
    logic l1a;
    logic bc0;
    logic bcr;
    logic ecr;
    logic resync;
    logic test_pulse;
  } command_t;

  typedef struct packed {
    logic armed;
    logic late;
  } shadow_t;

  localparam int NumVoters = 6;

  // flywheel
  logic                 sample;
  logic                 xing;
  logic                 xing_next;
  logic                 phase;
  logic                 first_phase1;
  logic                 crossing_end;
  logic                 stretch;
  logic                 rephase;
  logic                 missing;
  logic                 misplaced;
  logic [NumVoters-1:0] seu;

  sey_fast_cmd_flywheel u_flywheel (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .strobe_i      (fcmd_strobe_i),
      .sample_o      (sample),
      .xing_o        (xing),
      .xing_next_o   (xing_next),
      .phase_o       (phase),
      .first_phase1_o(first_phase1),
      .crossing_end_o(crossing_end),
      .stretch_o     (stretch),
      .rephase_o     (rephase),
      .missing_o     (missing),
      .misplaced_o   (misplaced),
      .seu_o         (seu[0])
  );

  // command byte, decoded in the phase-0 cycle that carries the strobe
  logic                    l1a;
  logic     [CmdCodeW-1:0] code;
  logic                    single;
  logic                    double;
  logic                    execute;
  command_t                command_d;
  command_t                command_q;

  sey_fast_cmd_decoder u_decoder (
      .byte_i  (fcmd_i),
      .l1a_o   (l1a),
      .code_o  (code),
      .single_o(single),
      .double_o(double)
  );

  assign execute = sample && !double;

  always_comb begin
    command_d = '0;
    if (execute) begin
      command_d.l1a = l1a;
      command_d.bc0 = code == CmdBc0;
      command_d.bcr = code == CmdBcr;
      command_d.ecr = code == CmdEcr;
      command_d.resync = code == CmdResync;
      command_d.test_pulse = code == CmdTestPulse;
    end
  end

  sey_tmr_reg #(
      .Width($bits(command_t))
  ) u_command (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (command_d),
      .q_o       (command_q),
      .mismatch_o(seu[1])
  );

  // crossing counter
  logic [BxW-1:0] orbit_last;
  logic [BxW-1:0] bx_q;
  logic [BxW-1:0] bx_d;
  logic           bx_en;

  assign orbit_last = (cfg.orbit < BxW'(OrbitMin)) ? BxW'(OrbitMin - 1) : cfg.orbit - 1'b1;
  assign bx_en = command_d.bcr || crossing_end;
  assign bx_d = (command_d.bcr || bx_q >= orbit_last) ? '0 : bx_q + 1'b1;

  sey_tmr_reg #(
      .Width(BxW)
  ) u_bx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (bx_en),
      .d_i       (bx_d),
      .q_o       (bx_q),
      .mismatch_o(seu[2])
  );

  // event counter: a reset acts in the phase-0 cycle, the accept counts in phase 1
  logic            evt_clear;
  logic            evt_en;
  logic [EvtW-1:0] evt_q;
  logic [EvtW-1:0] evt_d;

  assign evt_clear = command_d.ecr || command_d.resync;
  assign evt_en = evt_clear || command_q.l1a;
  assign evt_d = evt_clear ? '0 : evt_q + 1'b1;

  sey_tmr_reg #(
      .Width(EvtW)
  ) u_evt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (evt_en),
      .d_i       (evt_d),
      .q_o       (evt_q),
      .mismatch_o(seu[3])
  );

  // event-counter restarts, stepped with the clear
  logic [RestartsW-1:0] restarts_q;

  sey_tmr_reg #(
      .Width(RestartsW)
  ) u_restarts (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (evt_clear),
      .d_i       (restarts_q + 1'b1),
      .q_o       (restarts_q),
      .mismatch_o(seu[5])
  );

  // shadow apply
  // quiet is sampled in the first phase-1 cycle of each crossing, which is also
  // the cycle of the command pulses. The pulse goes out in the last cycle of
  // that crossing, so a crossing that is being stretched carries it in its
  // third cycle.
  shadow_t shadow_q;
  shadow_t shadow_d;
  logic    shadow_hit;
  logic    apply;

  assign shadow_hit = first_phase1 && (shadow_q.armed || command_q.resync) && timing.quiet;
  assign apply = (shadow_hit && !stretch) || (rephase && shadow_q.late);

  always_comb begin
    shadow_d = shadow_q;
    if (first_phase1) begin
      shadow_d.armed = (shadow_q.armed || command_q.resync) && !shadow_hit;
      shadow_d.late  = shadow_hit && stretch;
    end else if (rephase) begin
      shadow_d.late = 1'b0;
    end
  end

  sey_tmr_reg #(
      .Width($bits(shadow_t))
  ) u_shadow (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (shadow_d),
      .q_o       (shadow_q),
      .mismatch_o(seu[4])
  );

  // timing outputs
  assign timing.phase = phase;
  assign timing.xing = xing;
  assign timing.bx = bx_q;
  assign timing.evt = evt_q;
  assign timing.restarts = restarts_q;
  assign timing.l1a = command_q.l1a;
  assign timing.bc0 = command_q.bc0;
  assign timing.bcr = command_q.bcr;
  assign timing.ecr = command_q.ecr;
  assign timing.resync = command_q.resync;
  assign timing.test_pulse = command_q.test_pulse;
  assign timing.rephase = rephase;
  assign timing.apply_shadow = apply;
  assign timing.xing_next = xing_next;
  assign timing.stretch = stretch;

  // monitor pulses
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      single_error_o <= 1'b0;
      double_error_o <= 1'b0;
      unused_code_o <= 1'b0;
      strobe_missing_o <= 1'b0;
      strobe_misplaced_o <= 1'b0;
    end else begin
      single_error_o <= sample && single;
      double_error_o <= sample && double;
      unused_code_o <= execute && (code == CmdUnused6 || code == CmdUnused7);
      strobe_missing_o <= missing;
      strobe_misplaced_o <= misplaced;
    end
  end

  assign bc0_mismatch_o = command_q.bc0 && bx_q != '0;
  assign seu_o = |seu;

endmodule
