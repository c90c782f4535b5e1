rtl/chk/sey_fast_cmd_chk.sv
rtl/chk/sey_fast_cmd_copy_chk.sv
rtl/chk/sey_fast_cmd_bind.sv
