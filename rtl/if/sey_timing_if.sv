interface sey_timing_if;
  import sey_pkg::*;

  logic            phase;
  logic            xing;
  logic [ BxW-1:0] bx;
  logic            l1a;
  logic [EvtW-1:0] evt;
  logic [RestartsW-1:0] restarts;
  logic            bc0;
  logic            bcr;
  logic            ecr;
  logic            resync;
  logic            test_pulse;
  logic            rephase;
  logic            apply_shadow;
  logic            quiet;

  // Feed of the per-unit copies. A unit testbench has no copies, so it leaves these two unread
  // or undriven.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  logic            xing_next;
  logic            stretch;
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  modport src(
      output phase,
      output xing,
      output bx,
      output l1a,
      output evt,
      output restarts,
      output bc0,
      output bcr,
      output ecr,
      output resync,
      output test_pulse,
      output rephase,
      output apply_shadow,
      output xing_next,
      output stretch,
      input quiet
  );

  modport copy(
      input phase,
      input xing,
      input bx,
      input l1a,
      input evt,
      input restarts,
      input bc0,
      input bcr,
      input ecr,
      input resync,
      input test_pulse,
      input rephase,
      input apply_shadow,
      input xing_next,
      input stretch
  );

  modport unit(
      input phase,
      input xing,
      input bx,
      input l1a,
      input evt,
      input restarts,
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
      input restarts,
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
