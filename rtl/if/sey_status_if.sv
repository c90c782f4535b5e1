interface sey_status_if;
  import sey_pkg::*;

  // plain status values for the register file
  logic [ BxW-1:0] bx;
  logic [EvtW-1:0] evt;
  logic [     6:0] in_use;
  logic            throttle;
  logic            pattern_playing;
  logic            quiet;

  modport ctrl(
      input bx,
      input evt,
      input in_use,
      input throttle,
      input pattern_playing,
      input quiet
  );
endinterface
