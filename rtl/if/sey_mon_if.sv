interface sey_mon_if;
  import sey_pkg::*;

  // event pulses gathered from the units
  logic [NumMonEvents-1:0]               event_pulse;

  // register side
  logic [      AlarmW-1:0]               alarm;
  logic [      AlarmW-1:0]               alarm_clear;
  logic [      AlarmW-1:0]               irq_mask;
  logic [NumMonEvents-1:0][CounterW-1:0] counter;
  logic [NumMonEvents-1:0]               counter_clear;

  modport monitor(
      input event_pulse,
      output alarm,
      input alarm_clear,
      input irq_mask,
      output counter,
      input counter_clear
  );

  modport ctrl(
      input alarm,
      output alarm_clear,
      output irq_mask,
      input counter,
      output counter_clear
  );
endinterface
