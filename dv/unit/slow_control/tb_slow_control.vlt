`verilator_config

// the testbench stands in for every unit around slow control and the monitor,
// so interface members that only those units use stay unused or undriven here
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"

// the testbench mixes blocking stimulus at the falling clock edge with
// nonblocking unit stand-ins, and narrows DPI-C integers to register fields
lint_off -rule BLKSEQ -file "*dv/unit/slow_control/*"
lint_off -rule WIDTHEXPAND -file "*dv/unit/slow_control/*"
lint_off -rule WIDTHTRUNC -file "*dv/unit/slow_control/*"
lint_off -rule MULTIDRIVEN -file "*dv/unit/slow_control/*"
lint_off -rule PROCASSINIT -file "*dv/unit/slow_control/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/slow_control/*"
lint_off -rule DECLFILENAME -file "*dv/unit/slow_control/*"
lint_off -rule INITIALDLY -file "*dv/unit/slow_control/*"

// bus delays are computed at run time and some of them can be zero
lint_off -rule ZERODLY -file "*dv/unit/slow_control/*"
