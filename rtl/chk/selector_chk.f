rtl/chk/sey_selector_chk.sv
rtl/chk/sey_selector_bind.sv
