package sey_wrap_pkg;
  import sey_pkg::*;

  // every sey_cfg_if field, in its order
  typedef struct packed {
    logic [NumLinks-1:0]      link_enable;
    logic [NumLinks-1:0]      pattern_enable;
    logic [LatencyAddrW-1:0]  depth;
    logic [WindowW-1:0]       window;
    logic [BxW-1:0]           orbit;
    logic [GlobalOffsetW-1:0] global_offset;
    logic [7:0]               err_consecutive;
    logic [7:0]               err_in_span;
    logic [3:0]               order_slip;
    logic [StubCountW-1:0]    trunc_limit;
    logic [6:0]               throttle_high;
    logic [6:0]               throttle_low;
    logic [7:0]               pattern_last;
    logic                     pattern_loop;
    logic                     pattern_on_test_pulse;
    logic [15:0]              align_timeout;
    logic [AlignGuardW-1:0]   guard;
    logic [NumLinks-1:0]      prbs_enable;
    logic [LinkIdxW-1:0]      spy_link;
    spy_source_e              spy_source;
    logic [SpyAddrW-1:0]      spy_pretrigger;
    logic                     realign;
    logic                     pattern_start;
    logic                     pattern_stop;
    logic                     clear_counters;
    logic                     spy_arm;
    logic                     spy_trigger;
  } cfg_t;
endpackage
