rtl/chk/sey_aligner_chk.sv
rtl/chk/sey_aligner_bind.sv
