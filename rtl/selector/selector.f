rtl/selector/sey_selector.sv
