`verilator_config

// the testbench leaves the interface signals that the PRBS checkers do not read undriven
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"

// the reference is updated with blocking assignments at the clock edge
lint_off -rule BLKSEQ -file "*dv/unit/prbs/tb_prbs.sv"

// outputs of the rest of the unit, idle in this test
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/prbs/tb_prbs.sv" -match "Signal is not used: '*"

// stimulus passes integer expressions to narrow fields on purpose
lint_off -rule WIDTHTRUNC -file "*dv/unit/prbs/tb_prbs.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/prbs/tb_prbs.sv"

// helper functions take integer link indices, and the reference ignores the order markers
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/prbs/tb_prbs.sv" -match "Bits of function variable are not used*"

// the saturation case preloads the counters with force and release
lint_off -rule MULTIDRIVEN -file "*rtl/pattern/sey_prbs_check.sv" -match "*_count_q*"

// outputs of the rest of the unit in the shared harness, idle in this test
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/common/tb_pattern_unit.svh" -match "Signal is not used: '*"
