`verilator_config

// the testbench leaves the interface signals that the latency buffer does not read undriven
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"

// stimulus passes integer expressions to narrow fields on purpose
lint_off -rule WIDTHTRUNC -file "*dv/unit/latency_buffer/tb_latency_buffer.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/latency_buffer/tb_latency_buffer.sv"

// monitors update the model with blocking assignments at the clock edge
lint_off -rule BLKSEQ -file "*dv/unit/latency_buffer/tb_latency_buffer.sv"

// the testbench forces the held code word for one cycle to upset it
lint_off -rule MULTIDRIVEN -file "*rtl/latency_buffer/sey_latency_buffer.sv" -match "*read_code_q*"
