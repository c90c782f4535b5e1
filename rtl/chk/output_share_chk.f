rtl/chk/sey_output_share_chk.sv
rtl/chk/sey_output_share_bind.sv
