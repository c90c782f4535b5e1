TESTS += aligner_spec

aligner_spec_TOP := tb_aligner_spec
aligner_spec_SOURCES := rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) \
  $(sort $(wildcard rtl/prim/*.sv)) $(MODEL_FILES) $(shell cat rtl/aligner/aligner.f) \
  $(shell cat rtl/chk/aligner_chk.f) dv/unit/aligner_spec/tb_aligner_spec.sv
# rolled model loops cut the C++ build of this testbench to about a third, and -O1 compiles
# about a fifth faster than the default -Os and also runs faster
aligner_spec_VFLAGS := -Wall -Idv/unit/common $(LINT_WAIVERS) dv/unit/aligner_spec/tb_aligner_spec.vlt --unroll-count 2 \
  -CFLAGS -O1
