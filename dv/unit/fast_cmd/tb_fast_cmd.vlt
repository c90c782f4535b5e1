`verilator_config

// the testbench model works in int and longint
lint_off -rule WIDTHEXPAND -file "*dv/unit/fast_cmd/tb_fast_cmd.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/fast_cmd/tb_fast_cmd.sv"

// the checking process counts events as it compares them, in order
lint_off -rule BLKSEQ -file "*dv/unit/fast_cmd/tb_fast_cmd.sv"

// the fast command unit reads only the orbit length of the configuration
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sey_cfg_if.sv"
