`verilator_config

// the testbench drives only the interface fields that the tables and the selector read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"

// stimulus passes integer expressions to narrow fields on purpose
lint_off -rule WIDTHTRUNC -file "*dv/unit/coord_path/tb_coord_path.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/coord_path/tb_coord_path.sv"

// the crossing generator and the access driver are processes with blocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/coord_path/tb_coord_path.sv"

// the slot formats and the position take the whole stub and keep some of its bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/coord_path/tb_coord_path.sv" -match "Bits of function variable are not used*"
