rtl/readout/trigger_matcher/sey_trigger_matcher_runs.sv
rtl/readout/trigger_matcher/sey_trigger_matcher.sv
