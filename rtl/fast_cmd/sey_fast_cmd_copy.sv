module sey_fast_cmd_copy (
    input  logic              clk_i,
    input  logic              rst_ni,
           sey_timing_if.copy source,
           sey_timing_if.src  timing,
    output logic              seu_o
);

  logic xing;

  // Loaded from the flywheel's next state, so the copy shows phase 0 in the same cycle as the
  // flywheel itself.
  sey_tmr_reg #(
      .Width(1)
  ) u_xing (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (source.xing_next),
      .q_o       (xing),
      .mismatch_o(seu_o)
  );

  // A stretch is decided by the strobe of the cycle it starts in, so phase takes the flywheel's
  // stretch net rather than a register of its own.
  assign timing.xing = xing;
  assign timing.phase = !xing && !source.stretch;

  // pass-through
  assign timing.bx = source.bx;
  assign timing.l1a = source.l1a;
  assign timing.evt = source.evt;
  assign timing.restarts = source.restarts;
  assign timing.bc0 = source.bc0;
  assign timing.bcr = source.bcr;
  assign timing.ecr = source.ecr;
  assign timing.resync = source.resync;
  assign timing.test_pulse = source.test_pulse;
  assign timing.rephase = source.rephase;
  assign timing.apply_shadow = source.apply_shadow;
  assign timing.xing_next = source.xing_next;
  assign timing.stretch = source.stretch;

endmodule
