rtl/chk/sey_event_builder_chk.sv
rtl/chk/sey_event_builder_bind.sv
