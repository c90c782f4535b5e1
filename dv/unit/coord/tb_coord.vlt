`verilator_config

// the testbench leaves the interface signals that the two units do not read undriven
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"

// the reference is updated with blocking assignments at the clock edge
lint_off -rule BLKSEQ -file "*dv/unit/coord/*"

// stimulus passes integer expressions to narrow fields on purpose
lint_off -rule WIDTHTRUNC -file "*dv/unit/coord/*"
lint_off -rule WIDTHEXPAND -file "*dv/unit/coord/*"

// helper functions take integer indices and use their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/coord/*" -match "Bits of function variable are not used*"

// the upset taps come with the expectations of the top-level model, which this test does not call
lint_off -rule UNUSEDSIGNAL -file "*dv/seu/tb_seu_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*dv/seu/tb_seu_pkg.sv"

// the upset time that the tap returns is not needed here
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/coord/tb_coord_cases.svh" -match "*'at_ps'*"

// a tap number fits in a few bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/coord/tb_coord_tap.sv" -match "*'tap_id'*"

// the request counts of the upset taps start at zero and are advanced by the requester and the taps
lint_off -rule PROCASSINIT -file "*dv/seu/tb_seu_pkg.sv"
