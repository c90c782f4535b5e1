`verilator_config

// the testbench leaves the interface signals that the pattern injector does not read undriven
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"

// stimulus passes integer expressions to narrow fields on purpose
lint_off -rule WIDTHTRUNC -file "*dv/unit/pattern/tb_pattern.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/pattern/tb_pattern.sv"

// the model is updated with blocking assignments at the clock edge
lint_off -rule BLKSEQ -file "*dv/unit/pattern/tb_pattern.sv"

// helper tasks take integer indices and use their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/pattern/tb_pattern.sv" -match "Bits of function variable are not used*"
