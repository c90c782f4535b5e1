module sey_cfg_pack
  import sey_wrap_pkg::*;
(
    sey_cfg_if.unit cfg,
    output cfg_t cfg_o
);

  assign cfg_o.link_enable           = cfg.link_enable;
  assign cfg_o.pattern_enable        = cfg.pattern_enable;
  assign cfg_o.depth                 = cfg.depth;
  assign cfg_o.window                = cfg.window;
  assign cfg_o.orbit                 = cfg.orbit;
  assign cfg_o.global_offset         = cfg.global_offset;
  assign cfg_o.err_consecutive       = cfg.err_consecutive;
  assign cfg_o.err_in_span           = cfg.err_in_span;
  assign cfg_o.order_slip            = cfg.order_slip;
  assign cfg_o.trunc_limit           = cfg.trunc_limit;
  assign cfg_o.throttle_high         = cfg.throttle_high;
  assign cfg_o.throttle_low          = cfg.throttle_low;
  assign cfg_o.pattern_last          = cfg.pattern_last;
  assign cfg_o.pattern_loop          = cfg.pattern_loop;
  assign cfg_o.pattern_on_test_pulse = cfg.pattern_on_test_pulse;
  assign cfg_o.align_timeout         = cfg.align_timeout;
  assign cfg_o.guard                 = cfg.guard;
  assign cfg_o.prbs_enable           = cfg.prbs_enable;
  assign cfg_o.coord_enable          = cfg.coord_enable;
  assign cfg_o.output_enable         = cfg.output_enable;
  assign cfg_o.spy_link              = cfg.spy_link;
  assign cfg_o.spy_source            = cfg.spy_source;
  assign cfg_o.spy_pretrigger        = cfg.spy_pretrigger;
  assign cfg_o.realign               = cfg.realign;
  assign cfg_o.pattern_start         = cfg.pattern_start;
  assign cfg_o.pattern_stop          = cfg.pattern_stop;
  assign cfg_o.clear_counters        = cfg.clear_counters;
  assign cfg_o.spy_arm               = cfg.spy_arm;
  assign cfg_o.spy_trigger           = cfg.spy_trigger;
  assign cfg_o.output_flush          = cfg.output_flush;

endmodule
