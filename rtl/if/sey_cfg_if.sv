interface sey_cfg_if;
  import sey_pkg::*;

  // active configuration
  logic [     NumLinks-1:0] link_enable;
  logic [     NumLinks-1:0] pattern_enable;
  logic [ LatencyAddrW-1:0] depth;
  logic [      WindowW-1:0] window;
  logic [          BxW-1:0] orbit;
  logic [GlobalOffsetW-1:0] global_offset;
  logic [              7:0] err_consecutive;
  logic [              7:0] err_in_span;
  logic [              3:0] order_slip;
  logic [   StubCountW-1:0] trunc_limit;
  logic [              6:0] throttle_high;
  logic [              6:0] throttle_low;
  logic [              7:0] pattern_last;
  logic                     pattern_loop;
  logic                     pattern_on_test_pulse;
  logic [             15:0] align_timeout;
  logic [  AlignGuardW-1:0] guard;
  logic [     NumLinks-1:0] prbs_enable;
  logic [     NumLinks-1:0] coord_enable;
  logic [   NumOutputs-1:0] output_enable;
  logic [     LinkIdxW-1:0] spy_link;
  spy_source_e              spy_source;
  logic [     SpyAddrW-1:0] spy_pretrigger;

  // command pulses, one core cycle
  logic                     realign;
  logic                     pattern_start;
  logic                     pattern_stop;
  logic                     clear_counters;
  logic                     spy_arm;
  logic                     spy_trigger;
  logic [   NumOutputs-1:0] output_flush;

  modport ctrl(
      output link_enable,
      output pattern_enable,
      output depth,
      output window,
      output orbit,
      output global_offset,
      output err_consecutive,
      output err_in_span,
      output order_slip,
      output trunc_limit,
      output throttle_high,
      output throttle_low,
      output pattern_last,
      output pattern_loop,
      output pattern_on_test_pulse,
      output align_timeout,
      output guard,
      output prbs_enable,
      output coord_enable,
      output output_enable,
      output spy_link,
      output spy_source,
      output spy_pretrigger,
      output realign,
      output pattern_start,
      output pattern_stop,
      output clear_counters,
      output spy_arm,
      output spy_trigger,
      output output_flush
  );

  modport unit(
      input link_enable,
      input pattern_enable,
      input depth,
      input window,
      input orbit,
      input global_offset,
      input err_consecutive,
      input err_in_span,
      input order_slip,
      input trunc_limit,
      input throttle_high,
      input throttle_low,
      input pattern_last,
      input pattern_loop,
      input pattern_on_test_pulse,
      input align_timeout,
      input guard,
      input prbs_enable,
      input coord_enable,
      input output_enable,
      input spy_link,
      input spy_source,
      input spy_pretrigger,
      input realign,
      input pattern_start,
      input pattern_stop,
      input clear_counters,
      input spy_arm,
      input spy_trigger,
      input output_flush
  );
endinterface
