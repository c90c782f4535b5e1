TESTS += control

control_TOP := tb_slow_control
control_SOURCES := rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) \
  $(sort $(wildcard rtl/prim/*.sv)) $(shell cat rtl/slow_control/slow_control.f) \
  $(shell cat rtl/monitor/monitor.f) $(shell cat rtl/chk/control_chk.f) \
  dv/unit/slow_control/tb_i2c_bus_if.sv dv/unit/slow_control/tb_i2c_master_pkg.sv \
  dv/unit/slow_control/tb_slow_control.sv
control_CSOURCES := dv/unit/slow_control/sey_regs_dpi.c
control_VFLAGS := -Wall --timescale 1ns/1ps -CFLAGS -I$(ROOT)/sw $(LINT_WAIVERS) \
  dv/unit/slow_control/tb_slow_control.vlt
