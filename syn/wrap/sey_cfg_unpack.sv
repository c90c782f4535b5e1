module sey_cfg_unpack
  import sey_wrap_pkg::*;
(
    input cfg_t cfg_i,
    sey_cfg_if.ctrl cfg
);

  assign cfg.link_enable           = cfg_i.link_enable;
  assign cfg.pattern_enable        = cfg_i.pattern_enable;
  assign cfg.depth                 = cfg_i.depth;
  assign cfg.window                = cfg_i.window;
  assign cfg.orbit                 = cfg_i.orbit;
  assign cfg.global_offset         = cfg_i.global_offset;
  assign cfg.err_consecutive       = cfg_i.err_consecutive;
  assign cfg.err_in_span           = cfg_i.err_in_span;
  assign cfg.order_slip            = cfg_i.order_slip;
  assign cfg.trunc_limit           = cfg_i.trunc_limit;
  assign cfg.throttle_high         = cfg_i.throttle_high;
  assign cfg.throttle_low          = cfg_i.throttle_low;
  assign cfg.pattern_last          = cfg_i.pattern_last;
  assign cfg.pattern_loop          = cfg_i.pattern_loop;
  assign cfg.pattern_on_test_pulse = cfg_i.pattern_on_test_pulse;
  assign cfg.align_timeout         = cfg_i.align_timeout;
  assign cfg.guard                 = cfg_i.guard;
  assign cfg.prbs_enable           = cfg_i.prbs_enable;
  assign cfg.coord_enable          = cfg_i.coord_enable;
  assign cfg.output_enable         = cfg_i.output_enable;
  assign cfg.spy_link              = cfg_i.spy_link;
  assign cfg.spy_source            = cfg_i.spy_source;
  assign cfg.spy_pretrigger        = cfg_i.spy_pretrigger;
  assign cfg.realign               = cfg_i.realign;
  assign cfg.pattern_start         = cfg_i.pattern_start;
  assign cfg.pattern_stop          = cfg_i.pattern_stop;
  assign cfg.clear_counters        = cfg_i.clear_counters;
  assign cfg.spy_arm               = cfg_i.spy_arm;
  assign cfg.spy_trigger           = cfg_i.spy_trigger;
  assign cfg.output_flush          = cfg_i.output_flush;

endmodule
