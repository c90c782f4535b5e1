rtl/slow_control/sey_i2c_filter.sv
rtl/slow_control/sey_i2c_target.sv
rtl/slow_control/sey_shadow_regs.sv
rtl/slow_control/sey_regfile.sv
rtl/slow_control/sey_counter_port.sv
rtl/slow_control/sey_pattern_port.sv
rtl/slow_control/sey_spy_port.sv
rtl/slow_control/sey_coord_port.sv
rtl/slow_control/sey_slow_control.sv
