`verilator_config

// the testbench drives the design on the falling edge with blocking assignments so that every
// value is settled before the rising edge that samples it
lint_off -rule BLKSEQ -file "*dv/top/*.sv"

// stimulus arithmetic mixes 32-bit random numbers and 64-bit crossing counts on purpose
lint_off -rule WIDTHEXPAND -file "*dv/top/*.sv"
lint_off -rule WIDTHTRUNC -file "*dv/top/*.sv"

// counters of the testbench start at zero and are then advanced by the processes that own them
lint_off -rule PROCASSINIT -file "*dv/top/*.sv"

// the interrupt output is not part of these tests, and some command codes are kept for reference
lint_off -rule UNUSEDSIGNAL -file "*dv/top/*.sv"
lint_off -rule UNUSEDPARAM -file "*dv/top/*.sv"
