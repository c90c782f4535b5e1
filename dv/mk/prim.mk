TESTS += prim_secded prim_tmr_reg prim_crc32_step prim_ram_1p

prim_secded_TOP := tb_sey_secded
prim_secded_SOURCES := rtl/pkg/sey_pkg.sv rtl/prim/sey_secded_enc.sv rtl/prim/sey_secded_dec.sv \
  dv/unit/prim/tb_secded_case.sv dv/unit/prim/tb_sey_secded.sv

prim_tmr_reg_TOP := tb_sey_tmr_reg
prim_tmr_reg_SOURCES := rtl/prim/sey_tmr_reg.sv dv/unit/prim/tb_sey_tmr_reg.sv

prim_crc32_step_TOP := tb_sey_crc32_step
prim_crc32_step_SOURCES := rtl/prim/sey_crc32_step.sv dv/unit/prim/tb_sey_crc32_step.sv
prim_crc32_step_CSOURCES := dv/unit/prim/crc32_ref.cpp
prim_crc32_step_LDLIBS := -lz

prim_ram_1p_TOP := tb_sey_ram_1p
prim_ram_1p_SOURCES := rtl/prim/sey_ram_1p.sv $(MODEL_FILES) dv/unit/prim/tb_ram_case.sv \
  dv/unit/prim/tb_sey_ram_1p.sv
