# coordinate tables bring-up test

TESTS += coord_smoke

COORD_UNIT_SOURCES := rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) \
  $(sort $(wildcard rtl/prim/*.sv)) $(MODEL_FILES) $(shell cat rtl/coord/coord.f) \
  $(shell cat rtl/chk/coord_chk.f)

coord_smoke_TOP := tb_coord_smoke
coord_smoke_SOURCES := $(COORD_UNIT_SOURCES) dv/unit/coord_smoke/tb_coord_smoke.sv
coord_smoke_VFLAGS := -Wall $(LINT_WAIVERS) dv/unit/coord_smoke/tb_coord_smoke.vlt
