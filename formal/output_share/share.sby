# run from the repository root: make formal
[tasks]
bmc
cover
cover_steer
small_bmc
small_cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 14
cover_steer: mode cover
cover_steer: depth 21
small_bmc: mode bmc
small_bmc: depth 12
small_cover: mode cover
small_cover: depth 12
# traces are written from the witness by yosys sim, because smtbmc takes minutes to dump the rams
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
# The FIFOs keep the specification's 512 words and 141-word room rule. The builder side keeps
# each output below 31 words, so the room rule is never reached. Each step past the eighth takes
# minutes, so the bounded proof stops at depth 10.
bmc: read_slang sey_pkg.sv sey_cfg_if.sv sey_frag_if.sv sey_return_if.sv sey_share_stat_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_2p.sv sey_sram_2p_formal.sv RM_IHPSG13_2P_512x32_c2_bm_bist.sv RM_IHPSG13_2P_512x16_c2_bm_bist.sv sey_output_fifo.sv sey_output_share.sv sey_share_formal.sv --top sey_share_formal
cover: read_slang sey_pkg.sv sey_cfg_if.sv sey_frag_if.sv sey_return_if.sv sey_share_stat_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_2p.sv sey_sram_2p_formal.sv RM_IHPSG13_2P_512x32_c2_bm_bist.sv RM_IHPSG13_2P_512x16_c2_bm_bist.sv sey_output_fifo.sv sey_output_share.sv sey_share_formal.sv --top sey_share_formal -G CoverMask=1014
cover_steer: read_slang sey_pkg.sv sey_cfg_if.sv sey_frag_if.sv sey_return_if.sv sey_share_stat_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_2p.sv sey_sram_2p_formal.sv RM_IHPSG13_2P_512x32_c2_bm_bist.sv RM_IHPSG13_2P_512x16_c2_bm_bist.sv sey_output_fifo.sv sey_output_share.sv sey_share_formal.sv --top sey_share_formal -G Steer=1 -G CoverMask=9
# The small tasks give each output 8 words and take 3 words as the longest fragment, with
# fragments of one to three words, so that an output is passed over for room and fills up within
# the bound. Their macro models keep 8 words. A FIFO of 16 words with 6-word fragments fills at
# step 18, which the bounded proof does not reach in the time CI allows.
small_bmc: read_slang -D SEY_KEPT_WORDS=8 sey_pkg.sv sey_cfg_if.sv sey_frag_if.sv sey_return_if.sv sey_share_stat_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_2p.sv sey_sram_2p_formal.sv RM_IHPSG13_2P_512x32_c2_bm_bist.sv RM_IHPSG13_2P_512x16_c2_bm_bist.sv sey_output_fifo.sv sey_output_share.sv sey_share_formal.sv --top sey_share_formal -G Depth=8 -G FragmentWords=3 -G MaxLength=3
small_cover: read_slang -D SEY_KEPT_WORDS=8 sey_pkg.sv sey_cfg_if.sv sey_frag_if.sv sey_return_if.sv sey_share_stat_if.sv sey_secded_enc.sv sey_secded_dec.sv sey_tmr_reg.sv sey_ram_2p.sv sey_sram_2p_formal.sv RM_IHPSG13_2P_512x32_c2_bm_bist.sv RM_IHPSG13_2P_512x16_c2_bm_bist.sv sey_output_fifo.sv sey_output_share.sv sey_share_formal.sv --top sey_share_formal -G Depth=8 -G FragmentWords=3 -G MaxLength=3 -G CoverMask=3072
# the macro models leave their upset signals undriven, which makes them free in every cycle
setundef -anyseq
prep -top sey_share_formal

[files]
rtl/pkg/sey_pkg.sv
rtl/if/sey_cfg_if.sv
rtl/if/sey_frag_if.sv
rtl/if/sey_return_if.sv
rtl/if/sey_share_stat_if.sv
rtl/prim/sey_secded_enc.sv
rtl/prim/sey_secded_dec.sv
rtl/prim/sey_tmr_reg.sv
rtl/prim/sey_ram_2p.sv
formal/output_share/sey_sram_2p_formal.sv
formal/output_share/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
formal/output_share/RM_IHPSG13_2P_512x16_c2_bm_bist.sv
rtl/readout/output_share/sey_output_fifo.sv
rtl/readout/output_share/sey_output_share.sv
formal/output_share/sey_share_formal.sv
