rtl/coord/sey_coord_lut.sv
