# run from the repository root: make formal_deep
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
# up to 14 accepts outstanding
read_slang sey_pkg.sv sey_timing_if.sv sey_cfg_if.sv sey_row_if.sv sey_ring_if.sv sey_tmr_reg.sv sey_trigger_matcher_runs.sv sey_trigger_matcher.sv sey_matcher_formal.sv --top sey_matcher_formal -G Credits=4 -G Runs=2 -G Track=16
prep -top sey_matcher_formal

[files]
rtl/pkg/sey_pkg.sv
rtl/if/sey_timing_if.sv
rtl/if/sey_cfg_if.sv
rtl/if/sey_row_if.sv
rtl/if/sey_ring_if.sv
rtl/prim/sey_tmr_reg.sv
rtl/readout/trigger_matcher/sey_trigger_matcher_runs.sv
rtl/readout/trigger_matcher/sey_trigger_matcher.sv
formal/readout/sey_matcher_formal.sv
