rtl/pkg/sey_pkg.sv
rtl/if/sey_align_stat_if.sv
rtl/if/sey_aligned_if.sv
rtl/if/sey_cfg_if.sv
rtl/if/sey_coord_if.sv
rtl/if/sey_coord_access_if.sv
rtl/if/sey_ebuf_if.sv
rtl/if/sey_mon_if.sv
rtl/if/sey_pattern_access_if.sv
rtl/if/sey_ring_if.sv
rtl/if/sey_row_if.sv
rtl/if/sey_rx_if.sv
rtl/if/sey_rx_mon_if.sv
rtl/if/sey_status_if.sv
rtl/if/sey_inject_if.sv
rtl/if/sey_prbs_if.sv
rtl/if/sey_spy_if.sv
rtl/if/sey_timing_if.sv
rtl/if/sey_frag_if.sv
rtl/if/sey_return_if.sv
rtl/if/sey_share_stat_if.sv
rtl/prim/sey_secded_enc.sv
rtl/prim/sey_secded_dec.sv
rtl/prim/sey_tmr_reg.sv
rtl/prim/sey_sync.sv
rtl/prim/sey_reset_sync.sv
rtl/prim/sey_ram_1p.sv
rtl/prim/sey_ram_2p.sv
rtl/prim/sey_crc32_step.sv
rtl/link_rx/sey_async_fifo.sv
rtl/link_rx/sey_link_rx_front.sv
rtl/link_rx/sey_link_rx_counters.sv
rtl/link_rx/sey_link_rx.sv
rtl/aligner/sey_aligner_span.sv
rtl/aligner/sey_aligner_lane.sv
rtl/aligner/sey_aligner.sv
rtl/pattern/sey_prbs_check.sv
rtl/pattern/sey_spy.sv
rtl/pattern/sey_pattern.sv
rtl/coord/sey_coord_lut.sv
rtl/selector/sey_selector.sv
rtl/latency_buffer/sey_latency_buffer.sv
rtl/readout/trigger_matcher/sey_trigger_matcher_runs.sv
rtl/readout/trigger_matcher/sey_trigger_matcher.sv
rtl/readout/event_buffer/sey_ebuf_desc_queue.sv
rtl/readout/event_buffer/sey_ebuf_ring.sv
rtl/readout/event_buffer/sey_event_buffer.sv
rtl/readout/event_builder/sey_event_builder.sv
rtl/readout/output_share/sey_output_fifo.sv
rtl/readout/output_share/sey_output_share.sv
rtl/fast_cmd/sey_fast_cmd_decoder.sv
rtl/fast_cmd/sey_fast_cmd_flywheel.sv
rtl/fast_cmd/sey_fast_cmd.sv
rtl/fast_cmd/sey_fast_cmd_copy.sv
rtl/slow_control/sey_i2c_filter.sv
rtl/slow_control/sey_i2c_target.sv
rtl/slow_control/sey_shadow_regs.sv
rtl/slow_control/sey_regfile.sv
rtl/slow_control/sey_counter_port.sv
rtl/slow_control/sey_pattern_port.sv
rtl/slow_control/sey_spy_port.sv
rtl/slow_control/sey_coord_port.sv
rtl/slow_control/sey_slow_control.sv
rtl/monitor/sey_monitor.sv
rtl/top/sey_roc_top.sv
