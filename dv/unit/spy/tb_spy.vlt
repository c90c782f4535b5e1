`verilator_config

// the testbench leaves the interface signals that the spy does not read undriven
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"

// the reference is updated with blocking assignments at the clock edge
lint_off -rule BLKSEQ -file "*dv/unit/spy/tb_spy.sv"

// stimulus passes integer expressions to narrow fields on purpose
lint_off -rule WIDTHTRUNC -file "*dv/unit/spy/tb_spy.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/spy/tb_spy.sv"

// outputs of the rest of the unit, idle in this test
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/spy/tb_spy.sv" -match "Signal is not used: '*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/spy/tb_spy.sv" -match "Bits of function variable are not used*"

// outputs of the rest of the unit in the shared harness, idle in this test
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/common/tb_pattern_unit.svh" -match "Signal is not used: '*"
