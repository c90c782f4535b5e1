rtl/pattern/sey_pattern.sv
