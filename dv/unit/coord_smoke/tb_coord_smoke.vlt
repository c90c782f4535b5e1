`verilator_config

// the testbench drives only the timing and configuration fields that the tables read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"
lint_off -rule UNDRIVEN -file "*rtl/if/*"

// stimulus passes integer expressions to narrow fields on purpose
lint_off -rule WIDTHTRUNC -file "*dv/unit/coord_smoke/tb_coord_smoke.sv"
lint_off -rule WIDTHEXPAND -file "*dv/unit/coord_smoke/tb_coord_smoke.sv"

// the crossing generator and the access driver are written as processes with blocking assignments
lint_off -rule BLKSEQ -file "*dv/unit/coord_smoke/tb_coord_smoke.sv"

// helper tasks take integer indices and use their low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/coord_smoke/tb_coord_smoke.sv" -match "Bits of function variable are not used*"
