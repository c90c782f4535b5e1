`verilator_config

// the harnesses reset themselves in their first cycle through an initial value, which is how the
// formal flow starts them, and the testbench clock starts low
lint_off -rule PROCASSINIT -file "*formal/readout/sey_*_formal.sv"
lint_off -rule PROCASSINIT -file "*dv/unit/formal_readout/tb_formal_readout.sv"

// the harnesses leave the monitor outputs of the units open and read a few descriptor fields
lint_off -rule UNUSEDSIGNAL -file "*formal/readout/sey_*_formal.sv"

// the formal macro models leave their BIST port open
lint_off -rule UNUSEDSIGNAL -file "*formal/readout/RM_IHPSG13_1P_*"

// at two links the ring stores the first two words of a row and uses 256 of its 512 rows
lint_off -rule UNUSEDSIGNAL -file "*rtl/readout/event_buffer/sey_ebuf_ring.sv" -match "Bits of signal are not used: 'write_address_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/readout/event_buffer/sey_ebuf_ring.sv" -match "Bits of signal are not used: 'write_row_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/readout/event_buffer/sey_ebuf_ring.sv" -match "Bits of signal are not used: 'start_i'*"

// the harnesses leave the interface signals that the readout units do not read undriven
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"

// the switch that leaves out memory upsets acts only in the formal flow
lint_off -rule UNUSEDPARAM -file "*formal/readout/sey_readout_formal.sv" -match "*'Upsets'*"

// with one run entry the matcher compares the free count against a one-bit fill
lint_off -rule UNUSEDSIGNAL -file "*rtl/readout/trigger_matcher/sey_trigger_matcher_runs.sv" -match "Bits of signal are not used: 'runs_free_i'*"
