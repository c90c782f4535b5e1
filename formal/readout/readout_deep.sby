# run from the repository root: make formal_deep
[tasks]
bmc_clean
bmc_steer
bmc
bmc_runs
cover_drain

[options]
cover_drain: mode cover
cover_drain: depth 40
bmc_steer: mode bmc
bmc_steer: depth 33
bmc: mode bmc
bmc: depth 21
bmc_clean: mode bmc
bmc_clean: depth 23
bmc_runs: mode bmc
bmc_runs: depth 22
# traces are written from the witness by yosys sim, because smtbmc takes minutes to dump the rams
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
cover_drain: read_slang sey_pkg.sv sey_timing_if.sv sey_cfg_if.sv sey_row_if.sv sey_ring_if.sv sey_ebuf_if.sv sey_return_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_1p.sv RM_IHPSG13_1P_64x64_c2_bm_bist.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sey_trigger_matcher_runs.sv sey_trigger_matcher.sv sey_ebuf_desc_queue.sv sey_ebuf_ring.sv sey_event_buffer.sv sey_readout_formal.sv --top sey_readout_formal -G Credits=4 -G Steer=1 -G Upsets=0 -G CoverMask=3200
bmc_steer: read_slang sey_pkg.sv sey_timing_if.sv sey_cfg_if.sv sey_row_if.sv sey_ring_if.sv sey_ebuf_if.sv sey_return_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_1p.sv RM_IHPSG13_1P_64x64_c2_bm_bist.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sey_trigger_matcher_runs.sv sey_trigger_matcher.sv sey_ebuf_desc_queue.sv sey_ebuf_ring.sv sey_event_buffer.sv sey_readout_formal.sv --top sey_readout_formal -G Credits=4 -G Steer=1 -G Upsets=0
bmc: read_slang sey_pkg.sv sey_timing_if.sv sey_cfg_if.sv sey_row_if.sv sey_ring_if.sv sey_ebuf_if.sv sey_return_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_1p.sv RM_IHPSG13_1P_64x64_c2_bm_bist.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sey_trigger_matcher_runs.sv sey_trigger_matcher.sv sey_ebuf_desc_queue.sv sey_ebuf_ring.sv sey_event_buffer.sv sey_readout_formal.sv --top sey_readout_formal -G Credits=4
bmc_clean: read_slang sey_pkg.sv sey_timing_if.sv sey_cfg_if.sv sey_row_if.sv sey_ring_if.sv sey_ebuf_if.sv sey_return_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_1p.sv RM_IHPSG13_1P_64x64_c2_bm_bist.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sey_trigger_matcher_runs.sv sey_trigger_matcher.sv sey_ebuf_desc_queue.sv sey_ebuf_ring.sv sey_event_buffer.sv sey_readout_formal.sv --top sey_readout_formal -G Credits=4 -G Upsets=0
bmc_runs: read_slang sey_pkg.sv sey_timing_if.sv sey_cfg_if.sv sey_row_if.sv sey_ring_if.sv sey_ebuf_if.sv sey_return_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_1p.sv RM_IHPSG13_1P_64x64_c2_bm_bist.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sey_trigger_matcher_runs.sv sey_trigger_matcher.sv sey_ebuf_desc_queue.sv sey_ebuf_ring.sv sey_event_buffer.sv sey_readout_formal.sv --top sey_readout_formal -G Credits=1
# the macro models leave their upset signals undriven, which makes them free in every cycle
setundef -anyseq
prep -top sey_readout_formal

[files]
rtl/pkg/sey_pkg.sv
rtl/if/sey_timing_if.sv
rtl/if/sey_cfg_if.sv
rtl/if/sey_row_if.sv
rtl/if/sey_ring_if.sv
rtl/if/sey_ebuf_if.sv
rtl/if/sey_return_if.sv
rtl/prim/sey_secded_enc.sv
rtl/prim/sey_secded_dec.sv
rtl/prim/sey_tmr_reg.sv
rtl/prim/sey_ram_1p.sv
formal/readout/RM_IHPSG13_1P_64x64_c2_bm_bist.sv
formal/readout/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
rtl/readout/trigger_matcher/sey_trigger_matcher_runs.sv
rtl/readout/trigger_matcher/sey_trigger_matcher.sv
rtl/readout/event_buffer/sey_ebuf_desc_queue.sv
rtl/readout/event_buffer/sey_ebuf_ring.sv
rtl/readout/event_buffer/sey_event_buffer.sv
formal/readout/sey_readout_formal.sv
