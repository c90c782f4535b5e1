rtl/pattern/sey_prbs_check.sv
rtl/pattern/sey_spy.sv
rtl/pattern/sey_pattern.sv
