rtl/chk/sey_latency_buffer_chk.sv
rtl/chk/sey_latency_buffer_bind.sv
