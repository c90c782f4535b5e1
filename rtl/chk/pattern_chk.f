rtl/chk/sey_pattern_chk.sv
rtl/chk/sey_pattern_bind.sv
rtl/chk/sey_prbs_check_chk.sv
rtl/chk/sey_prbs_check_bind.sv
rtl/chk/sey_spy_chk.sv
rtl/chk/sey_spy_bind.sv
