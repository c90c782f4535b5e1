rtl/chk/sey_link_rx_chk.sv
rtl/chk/sey_link_rx_bind.sv
rtl/chk/sey_aligner_chk.sv
rtl/chk/sey_aligner_bind.sv
rtl/chk/sey_pattern_chk.sv
rtl/chk/sey_pattern_bind.sv
rtl/chk/sey_prbs_check_chk.sv
rtl/chk/sey_prbs_check_bind.sv
rtl/chk/sey_spy_chk.sv
rtl/chk/sey_spy_bind.sv
rtl/chk/sey_coord_lut_chk.sv
rtl/chk/sey_coord_lut_bind.sv
rtl/chk/sey_selector_chk.sv
rtl/chk/sey_selector_bind.sv
rtl/chk/sey_latency_buffer_chk.sv
rtl/chk/sey_latency_buffer_bind.sv
rtl/chk/sey_trigger_matcher_chk.sv
rtl/chk/sey_trigger_matcher_bind.sv
rtl/chk/sey_event_buffer_chk.sv
rtl/chk/sey_event_buffer_bind.sv
rtl/chk/sey_event_builder_chk.sv
rtl/chk/sey_event_builder_bind.sv
rtl/chk/sey_output_share_chk.sv
rtl/chk/sey_output_share_bind.sv
rtl/chk/sey_fast_cmd_chk.sv
rtl/chk/sey_fast_cmd_copy_chk.sv
rtl/chk/sey_fast_cmd_bind.sv
rtl/chk/sey_i2c_target_chk.sv
rtl/chk/sey_regfile_chk.sv
rtl/chk/sey_pattern_port_chk.sv
rtl/chk/sey_spy_port_chk.sv
rtl/chk/sey_coord_port_chk.sv
rtl/chk/sey_monitor_chk.sv
rtl/chk/sey_control_bind.sv
