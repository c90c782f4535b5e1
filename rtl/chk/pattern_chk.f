rtl/chk/sey_pattern_chk.sv
rtl/chk/sey_pattern_bind.sv
