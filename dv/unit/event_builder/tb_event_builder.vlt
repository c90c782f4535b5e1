`verilator_config

// the testbench model works in int and fills wide fields from $urandom
lint_off -rule WIDTHEXPAND -file "*dv/unit/event_builder/tb_event_builder.sv"
lint_off -rule WIDTHTRUNC -file "*dv/unit/event_builder/tb_event_builder.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/event_builder/tb_event_builder.sv"

// the driver and the stream check keep their queues in process order
lint_off -rule BLKSEQ -file "*dv/unit/event_builder/tb_event_builder.sv"

// the event builder reads only the truncation limit and the window size
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sey_cfg_if.sv"
