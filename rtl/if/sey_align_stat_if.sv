interface sey_align_stat_if;
  import sey_pkg::*;

  logic [         1:0]                                         state;
  logic                                                        timeout;
  logic                                                        done;
  logic [     BxW-1:0]                                         reference_arrival;
  logic [     BxW-1:0]                                         reference_bx;
  logic [NumLinks-1:0]                                         masked;
  logic [NumLinks-1:0]                                         out_of_range;
  logic [NumLinks-1:0][              DelayW-1:0]               delay;
  logic [NumLinks-1:0][                     1:0]               link_state;
  logic [NumLinks-1:0][                 BxW-1:0]               arrival;
  logic [NumLinks-1:0][AlignCountersPerLink-1:0][CounterW-1:0] counter;
  logic [NumLinks-1:0][AlignCountersPerLink-1:0]               counter_clear;

  modport aligner(
      output state,
      output timeout,
      output done,
      output reference_arrival,
      output reference_bx,
      output masked,
      output out_of_range,
      output delay,
      output link_state,
      output arrival,
      output counter,
      input counter_clear
  );

  modport ctrl(
      input state,
      input timeout,
      input done,
      input reference_arrival,
      input reference_bx,
      input masked,
      input out_of_range,
      input delay,
      input link_state,
      input arrival,
      input counter,
      output counter_clear
  );
endinterface
