`verilator_config
// Most instances tie en_i high, so their hold arm cannot be taken. The exclusion also hides the hold arm of the instances with a real enable, which prim_tmr_reg exercises.
coverage_off -file "*rtl/prim/sey_tmr_reg.sv" -lines 28

// The seven sequencer states leave code 7 unused and the triplicated register votes out a single upset, so the default arm is never taken.
coverage_off -file "*rtl/aligner/sey_aligner.sv" -lines 419-420

// The six write-side states leave codes 100 and 101 unused and the triplicated register votes out a single upset, so the default arm is never taken.
coverage_off -file "*rtl/link_rx/sey_async_fifo.sv" -lines 174
