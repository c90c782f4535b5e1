# run from the repository root: make formal
[tasks]
order
order_one
cover

[options]
order: mode prove
order: depth 4
order_one: mode prove
order_one: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
order: read_slang sey_pkg.sv sey_timing_if.sv sey_cfg_if.sv sey_row_if.sv sey_ring_if.sv sey_tmr_reg.sv sey_trigger_matcher_runs.sv sey_trigger_matcher.sv sey_matcher_formal.sv --top sey_matcher_formal -G Credits=4 -G Runs=2 -G Track=8
order_one: read_slang sey_pkg.sv sey_timing_if.sv sey_cfg_if.sv sey_row_if.sv sey_ring_if.sv sey_tmr_reg.sv sey_trigger_matcher_runs.sv sey_trigger_matcher.sv sey_matcher_formal.sv --top sey_matcher_formal -G Credits=1 -G Runs=1 -G Track=8
cover: read_slang sey_pkg.sv sey_timing_if.sv sey_cfg_if.sv sey_row_if.sv sey_ring_if.sv sey_tmr_reg.sv sey_trigger_matcher_runs.sv sey_trigger_matcher.sv sey_matcher_formal.sv --top sey_matcher_formal -G Credits=1 -G Runs=2 -G Track=8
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
