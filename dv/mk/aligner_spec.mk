TESTS += aligner_spec

aligner_spec_TOP := tb_aligner_spec
aligner_spec_SOURCES := rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) \
  $(sort $(wildcard rtl/prim/*.sv)) $(MODEL_FILES) $(shell cat rtl/aligner/aligner.f) \
  $(shell cat rtl/chk/aligner_chk.f) dv/unit/aligner_spec/tb_aligner_spec.sv
# rolled model loops cut the C++ build of this testbench to about a third, and -O1 compiles
# about a fifth faster than the default -Os and also runs faster
aligner_spec_VFLAGS := -Wall -Idv/unit/common $(LINT_WAIVERS) dv/unit/aligner_spec/tb_aligner_spec.vlt --unroll-count 2 \
  -CFLAGS -O1
# ALIGNER_SPEC_ONLY=<case> runs align_basic and that case alone (names in the testbench's last block)
aligner_spec_PLUSARGS = $(SIM_PLUSARGS)$(if $(ALIGNER_SPEC_ONLY), +only=$(ALIGNER_SPEC_ONLY))
