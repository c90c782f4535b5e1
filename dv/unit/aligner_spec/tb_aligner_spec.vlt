`verilator_config

// the testbench drives the shared interfaces for the aligner alone, so the
// members that only other units read or write stay unused here
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"

// the testbench process drives the crossing with blocking updates of its own
// model state and nonblocking updates of the design inputs
lint_off -rule BLKSEQ -file "*dv/unit/aligner_spec/tb_aligner_spec.sv"

// reset and the crossing index start from declared values before the clock runs
lint_off -rule PROCASSINIT -file "*dv/unit/aligner_spec/tb_aligner_spec.sv"

// model helpers take whole words and loop indices and use part of them
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/aligner_spec/tb_aligner_spec.sv"
