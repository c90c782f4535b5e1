rtl/chk/sey_trigger_matcher_chk.sv
rtl/chk/sey_trigger_matcher_bind.sv
rtl/chk/sey_event_buffer_chk.sv
rtl/chk/sey_event_buffer_bind.sv
