`verilator_config

// the package holds every named width and field of the chip, and no single
// build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sey_pkg.sv"

// the stub field accessors take the whole stub and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/sey_pkg.sv" -match "Bits of function variable are not used: 'stub'*"

// the clear-latched command pulse is part of the configuration interface, but
// only the link receivers hold latched statuses and the register file clears
// them through rx_mon.latched_clear, so no unit reads the pulse
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sey_cfg_if.sv" -match "Signal is not used: 'clear_latched'*"

// the reset synchronizer clears on its pin asynchronously, and a testbench may
// also sample the same pin on its own clock
lint_off -rule SYNCASYNCNET -file "*dv/*"
