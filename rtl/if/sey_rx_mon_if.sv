interface sey_rx_mon_if;
  import sey_pkg::*;

  logic [NumLinks-1:0][RxCountersPerLink-1:0][CounterW-1:0] counter;
  logic [NumLinks-1:0][RxCountersPerLink-1:0]               latched;
  logic [NumLinks-1:0][RxCountersPerLink-1:0]               counter_clear;
  logic [NumLinks-1:0][RxCountersPerLink-1:0]               latched_clear;
  logic [NumLinks-1:0]                                      error_event;

  modport rx(
      output counter,
      output latched,
      output error_event,
      input counter_clear,
      input latched_clear
  );
  modport ctrl(
      input counter,
      input latched,
      input error_event,
      output counter_clear,
      output latched_clear
  );
endinterface
