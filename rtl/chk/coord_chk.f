rtl/chk/sey_coord_lut_chk.sv
rtl/chk/sey_coord_lut_bind.sv
