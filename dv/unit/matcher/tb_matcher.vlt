`verilator_config

// the clocked testbench process keeps its model and knobs in blocking variables and drives the
// design through nonblocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/matcher/tb_matcher.sv"

// knobs have a default that the test sequences overwrite
lint_off -rule PROCASSINIT -file "*dv/unit/matcher/tb_matcher.sv"

// the package holds the reference model class
lint_off -rule DECLFILENAME -file "*dv/unit/matcher/tb_matcher_pkg.sv"

// the testbench leaves the interface signals that the readout units do not read undriven
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"
// the testbench forces the raw row held in the ring for one cycle to upset it
lint_off -rule MULTIDRIVEN -file "*rtl/readout/event_buffer/sey_ebuf_ring.sv" -match "*held_code_q*"
