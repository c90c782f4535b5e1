rtl/fast_cmd/sey_fast_cmd_decoder.sv
rtl/fast_cmd/sey_fast_cmd_flywheel.sv
rtl/fast_cmd/sey_fast_cmd.sv
rtl/fast_cmd/sey_fast_cmd_copy.sv
