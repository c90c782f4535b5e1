# coordinate tables and selector in the aligner's row timing, stretched crossings included

TESTS += coord_path

coord_path_TOP := tb_coord_path
coord_path_SOURCES := rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) \
  $(sort $(wildcard rtl/prim/*.sv)) $(MODEL_FILES) $(shell cat rtl/coord/coord.f) \
  $(shell cat rtl/selector/selector.f) $(shell cat rtl/chk/coord_chk.f) \
  $(shell cat rtl/chk/selector_chk.f) dv/unit/coord_path/tb_coord_path.sv
coord_path_VFLAGS := -Wall $(LINT_WAIVERS) dv/unit/coord_path/tb_coord_path.vlt
