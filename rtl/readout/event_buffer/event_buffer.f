rtl/readout/event_buffer/sey_ebuf_desc_queue.sv
rtl/readout/event_buffer/sey_ebuf_ring.sv
rtl/readout/event_buffer/sey_event_buffer.sv
