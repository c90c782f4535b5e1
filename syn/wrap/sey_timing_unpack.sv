module sey_timing_unpack
  import sey_wrap_pkg::*;
(
    input timing_t timing_i,
    sey_timing_if.src timing
);

  assign timing.phase        = timing_i.phase;
  assign timing.xing         = timing_i.xing;
  assign timing.bx           = timing_i.bx;
  assign timing.l1a          = timing_i.l1a;
  assign timing.evt          = timing_i.evt;
  assign timing.restarts     = timing_i.restarts;
  assign timing.bc0          = timing_i.bc0;
  assign timing.bcr          = timing_i.bcr;
  assign timing.ecr          = timing_i.ecr;
  assign timing.resync       = timing_i.resync;
  assign timing.test_pulse   = timing_i.test_pulse;
  assign timing.rephase      = timing_i.rephase;
  assign timing.apply_shadow = timing_i.apply_shadow;

  // no timing copy in a wrapper
  assign timing.xing_next    = 1'b0;
  assign timing.stretch      = 1'b0;

endmodule
