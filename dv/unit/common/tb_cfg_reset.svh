// register reset values, command pulses low
// the including module names its configuration interface cfg
task automatic cfg_reset_values();
  cfg.link_enable           = '1;
  cfg.pattern_enable        = '0;
  cfg.depth                 = LatencyAddrW'(DepthDefault);
  cfg.window                = WindowW'(3);
  cfg.orbit                 = BxW'(OrbitDefault);
  cfg.global_offset         = '0;
  cfg.err_consecutive       = 8'd8;
  cfg.err_in_span           = 8'd16;
  cfg.order_slip            = 4'd4;
  cfg.trunc_limit           = StubCountW'(TruncMax);
  cfg.throttle_high         = 7'h30;
  cfg.throttle_low          = 7'h20;
  cfg.pattern_last          = '0;
  cfg.pattern_loop          = 1'b0;
  cfg.pattern_on_test_pulse = 1'b0;
  cfg.align_timeout         = 16'h4000;
  cfg.realign               = 1'b0;
  cfg.pattern_start         = 1'b0;
  cfg.pattern_stop          = 1'b0;
  cfg.clear_counters        = 1'b0;
endtask
