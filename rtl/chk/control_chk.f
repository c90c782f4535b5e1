rtl/chk/sey_i2c_target_chk.sv
rtl/chk/sey_regfile_chk.sv
rtl/chk/sey_pattern_port_chk.sv
rtl/chk/sey_spy_port_chk.sv
rtl/chk/sey_coord_port_chk.sv
rtl/chk/sey_monitor_chk.sv
rtl/chk/sey_control_bind.sv
