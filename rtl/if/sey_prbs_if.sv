interface sey_prbs_if;
  import sey_pkg::*;

  logic [NumLinks-1:0]               locked;
  logic [NumLinks-1:0][CounterW-1:0] error_count;
  logic [NumLinks-1:0][CounterW-1:0] lock_loss_count;
  logic [NumLinks-1:0]               error_clear;
  logic [NumLinks-1:0]               lock_loss_clear;

  modport unit(
      output locked,
      output error_count,
      output lock_loss_count,
      input error_clear,
      input lock_loss_clear
  );
  modport ctrl(
      input locked,
      input error_count,
      input lock_loss_count,
      output error_clear,
      output lock_loss_clear
  );
endinterface
