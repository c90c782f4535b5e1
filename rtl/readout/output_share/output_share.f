rtl/readout/output_share/sey_output_fifo.sv
rtl/readout/output_share/sey_output_share.sv
