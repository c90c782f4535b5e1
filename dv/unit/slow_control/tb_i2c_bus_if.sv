interface tb_i2c_bus_if;
  logic scl_low;
  logic sda_low;
  logic scl_glitch;
  logic sda_glitch;
  logic sda_clean;
  realtime last_sda_change;
endinterface
