rtl/latency_buffer/sey_latency_buffer.sv
