interface sey_share_stat_if;
  import sey_pkg::*;

  // per-output status and counters for the register file
  logic [NumOutputs-1:0][  OutLevelW-1:0] level;
  logic [NumOutputs-1:0][OutCreditsW-1:0] credits;
  logic [NumOutputs-1:0]                  run_held;
  logic [NumOutputs-1:0]                  receiving;
  logic [NumOutputs-1:0]                  flush_pending;
  logic [OutputCounters-1:0][CounterW-1:0] counter;
  logic [OutputCounters-1:0]              counter_clear;

  modport share(
      output level,
      output credits,
      output run_held,
      output receiving,
      output flush_pending,
      output counter,
      input counter_clear
  );

  modport ctrl(
      input level,
      input credits,
      input run_held,
      input receiving,
      input flush_pending,
      input counter,
      output counter_clear
  );
endinterface
