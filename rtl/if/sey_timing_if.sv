interface sey_timing_if;
  import sey_pkg::*;

  logic            phase;
  logic            xing;
  logic [ BxW-1:0] bx;
  logic            l1a;
  logic [EvtW-1:0] evt;
  logic            bc0;
  logic            bcr;
  logic            ecr;
  logic            resync;
  logic            test_pulse;
  logic            rephase;
  logic            apply_shadow;
  logic            quiet;

  modport src(
      output phase,
      output xing,
      output bx,
      output l1a,
      output evt,
      output bc0,
      output bcr,
      output ecr,
      output resync,
      output test_pulse,
      output rephase,
      output apply_shadow,
      input quiet
  );

  modport unit(
      input phase,
      input xing,
      input bx,
      input l1a,
      input evt,
      input bc0,
      input bcr,
      input ecr,
      input resync,
      input test_pulse,
      input rephase,
      input apply_shadow
  );

  modport readout(
      input phase,
      input xing,
      input bx,
      input l1a,
      input evt,
      input bc0,
      input bcr,
      input ecr,
      input resync,
      input test_pulse,
      input rephase,
      input apply_shadow,
      output quiet
  );
endinterface
