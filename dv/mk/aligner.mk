TESTS += aligner

aligner_TOP := tb_sey_aligner
aligner_SOURCES := rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) \
  $(sort $(wildcard rtl/prim/*.sv)) $(MODEL_FILES) $(shell cat rtl/aligner/aligner.f) \
  $(shell cat rtl/chk/aligner_chk.f) dv/unit/aligner/tb_sey_aligner.sv
aligner_VFLAGS := -Wall -Idv/unit/common $(LINT_WAIVERS) dv/unit/aligner/tb_sey_aligner.vlt
