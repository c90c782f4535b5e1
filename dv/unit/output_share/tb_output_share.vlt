`verilator_config

// the testbench drives every configuration field, and the unit reads only the enables and flushes
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"

// the reference is stepped with blocking assignments at the clock edge
lint_off -rule BLKSEQ -file "*dv/unit/output_share/*"

// stimulus passes integer expressions to narrow fields on purpose
lint_off -rule WIDTHTRUNC -file "*dv/unit/output_share/*"
lint_off -rule WIDTHEXPAND -file "*dv/unit/output_share/*"

// helper functions take integer indices and use their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/output_share/*" -match "Bits of function variable are not used*"
