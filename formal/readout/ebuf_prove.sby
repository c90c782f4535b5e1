# run from the repository root: make formal
[tasks]
ownership
ownership_one

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
# the macro reads are free, so this proof does not follow the data
ownership: read_slang -D SEY_FREE_RAM sey_pkg.sv sey_cfg_if.sv sey_ring_if.sv sey_ebuf_if.sv sey_return_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_1p.sv RM_IHPSG13_1P_64x64_c2_bm_bist.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sey_ebuf_desc_queue.sv sey_ebuf_ring.sv sey_event_buffer.sv sey_ebuf_formal.sv --top sey_ebuf_formal -G Credits=4 -G Runs=2 -G Progress=0 -G FollowDesc=0
ownership_one: read_slang -D SEY_FREE_RAM sey_pkg.sv sey_cfg_if.sv sey_ring_if.sv sey_ebuf_if.sv sey_return_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_1p.sv RM_IHPSG13_1P_64x64_c2_bm_bist.sv RM_IHPSG13_1P_256x64_c2_bm_bist.sv sey_ebuf_desc_queue.sv sey_ebuf_ring.sv sey_event_buffer.sv sey_ebuf_formal.sv --top sey_ebuf_formal -G Credits=1 -G Runs=1 -G Progress=0 -G FollowDesc=0
setundef -anyseq
prep -top sey_ebuf_formal

[files]
rtl/pkg/sey_pkg.sv
rtl/if/sey_cfg_if.sv
rtl/if/sey_ring_if.sv
rtl/if/sey_ebuf_if.sv
rtl/if/sey_return_if.sv
rtl/prim/sey_secded_enc.sv
rtl/prim/sey_secded_dec.sv
rtl/prim/sey_tmr_reg.sv
rtl/prim/sey_ram_1p.sv
formal/readout/RM_IHPSG13_1P_64x64_c2_bm_bist.sv
formal/readout/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
rtl/readout/event_buffer/sey_ebuf_desc_queue.sv
rtl/readout/event_buffer/sey_ebuf_ring.sv
rtl/readout/event_buffer/sey_event_buffer.sv
formal/readout/sey_ebuf_formal.sv
