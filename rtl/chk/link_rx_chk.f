rtl/chk/sey_link_rx_chk.sv
rtl/chk/sey_link_rx_bind.sv
