`verilator_config

// the package holds every named width and field of the chip, and no single
// build uses all of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/sey_pkg.sv"

// the stub field accessors take the whole stub and return one field of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/sey_pkg.sv" -match "Bits of function variable are not used: 'stub'*"

// the reset synchronizer clears on its pin asynchronously, and a testbench may
// also sample the same pin on its own clock
lint_off -rule SYNCASYNCNET -file "*dv/*"

// the 1P and 2P macro models answer testbench requests through one package, and only the
// instance addressed by a request writes its variables
lint_off -rule MULTIDRIVENPROC -file "*dv/models/sey_sram_*_model.sv" -match "*sey_sram_model_pkg*"
