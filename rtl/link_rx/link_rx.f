rtl/link_rx/sey_async_fifo.sv
rtl/link_rx/sey_link_rx_front.sv
rtl/link_rx/sey_link_rx_counters.sv
rtl/link_rx/sey_link_rx.sv
