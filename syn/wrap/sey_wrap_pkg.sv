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
    logic [NumLinks-1:0]      coord_enable;
    logic [NumOutputs-1:0]    output_enable;
    logic [LinkIdxW-1:0]      spy_link;
    spy_source_e              spy_source;
    logic [SpyAddrW-1:0]      spy_pretrigger;
    logic                     realign;
    logic                     pattern_start;
    logic                     pattern_stop;
    logic                     clear_counters;
    logic                     spy_arm;
    logic                     spy_trigger;
    logic [NumOutputs-1:0]    output_flush;
  } cfg_t;

  // the sey_timing_if fields that a unit reads, in its order
  typedef struct packed {
    logic                 phase;
    logic                 xing;
    logic [BxW-1:0]       bx;
    logic                 l1a;
    logic [EvtW-1:0]      evt;
    logic [RestartsW-1:0] restarts;
    logic                 bc0;
    logic                 bcr;
    logic                 ecr;
    logic                 resync;
    logic                 test_pulse;
    logic                 rephase;
    logic                 apply_shadow;
  } timing_t;

  // every sey_aligned_if field, in its order
  typedef struct packed {
    aligned_row_t        row;
    logic                strobe;
    logic [BxW-1:0]      bx;
    logic                discontinuity;
    logic [NumLinks-1:0] out_of_sync;
  } aligned_t;
endpackage
