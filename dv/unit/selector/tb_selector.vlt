`verilator_config

// the selector reads only the row and strobe of its input interface
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sey_aligned_if.sv" -match "*'bx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sey_aligned_if.sv" -match "*'discontinuity'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sey_aligned_if.sv" -match "*'out_of_sync'*"

// stimulus passes integer expressions to narrow fields on purpose
lint_off -rule WIDTHTRUNC -file "*dv/unit/selector/tb_selector.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/selector/tb_selector.sv"

// the macro models come with their upset registry, which the selector build, having no macro, never calls
lint_off -rule UNUSEDSIGNAL -file "*dv/models/sey_sram_model_pkg.sv"

// the selector reads only the angles and enables of the coordinate interface
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sey_coord_if.sv" -match "*'load'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/sey_coord_if.sv" -match "*'position'*"

// the slot formats take the whole stub and keep some of its bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/selector/tb_selector.sv" -match "Bits of function variable are not used: 'stub'*"
