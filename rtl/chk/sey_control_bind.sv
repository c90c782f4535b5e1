bind sey_i2c_target sey_i2c_target_chk #(
    .HoldCycles(HoldCycles)
) u_i2c_target_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .scl_level_i(scl_level),
    .scl_fall_i (scl_fall),
    .sda_oe_i   (sda_oe_o),
    .write_i    (write_o),
    .read_i     (read_o),
    .scl_rise_i (scl_rise)
);

bind sey_regfile sey_regfile_chk #(
    .PlainW($bits(
        {
          link_enable_q,
          pattern_enable_q,
          sync_control_q,
          order_slip_q,
          trunc_limit_q,
          throttle_high_q,
          throttle_low_q,
          pattern_control_q,
          align_timeout_q,
          guard_q,
          prbs_enable_q,
          coord_enable_q,
          output_enable_q,
          spy_control_q,
          irq_mask_q,
          counter_select_q
        }
    )),
    .ActiveW($bits({depth_active_q, window_active_q, orbit_active_q, offset_active_q})),
    .PulseW($bits(pulse_q))
) u_regfile_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .phase_i(timing.phase),
    .apply_shadow_i(timing.apply_shadow),
    .write_i(write_i),
    .pending_i(pending_q.valid),
    .apply_i(apply),
    .plain_i({
      link_enable_q,
      pattern_enable_q,
      sync_control_q,
      order_slip_q,
      trunc_limit_q,
      throttle_high_q,
      throttle_low_q,
      pattern_control_q,
      align_timeout_q,
      guard_q,
      prbs_enable_q,
      coord_enable_q,
      output_enable_q,
      spy_control_q,
      irq_mask_q,
      counter_select_q
    }),
    .active_i({depth_active_q, window_active_q, orbit_active_q, offset_active_q}),
    .pulse_i(pulse_q),
    .shadow_status_i(shadow_status_q),
    .depth_i(cfg.depth),
    .window_i(cfg.window),
    .orbit_i(cfg.orbit),
    .err_consecutive_i(cfg.err_consecutive),
    .err_in_span_i(cfg.err_in_span),
    .order_slip_i(cfg.order_slip),
    .trunc_limit_i(cfg.trunc_limit)
);

bind sey_pattern_port sey_pattern_port_chk u_pattern_port_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (access.req),
    .we_i   (access.we),
    .link_i (access.link),
    .addr_i (access.addr),
    .wdata_i(access.wdata),
    .ack_i  (access.ack)
);

bind sey_spy_port sey_spy_port_chk u_spy_port_chk (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .req_i (access.req),
    .addr_i(access.addr),
    .ack_i (access.ack)
);

bind sey_monitor sey_monitor_chk u_monitor_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .event_pulse_i  (mon.event_pulse),
    .alarm_seu_i    (alarm_seu),
    .counter_i      (counter_q),
    .counter_clear_i(mon.counter_clear),
    .alarm_i        (alarm_q),
    .alarm_clear_i  (mon.alarm_clear),
    .irq_mask_i     (mon.irq_mask),
    .irq_i          (irq_o)
);

bind sey_coord_port sey_coord_port_chk u_coord_port_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .addr_write_i (addr_write_i),
    .data_write_i (data_write_i),
    .req_i        (access.req),
    .we_i         (access.we),
    .table_index_i(access.table_index),
    .entry_i      (access.entry),
    .wdata_i      (access.wdata),
    .ack_i        (access.ack)
);
