# PRBS checker and spy unit tests

TESTS += prbs spy

PATTERN_UNIT_SOURCES := rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) \
  $(sort $(wildcard rtl/prim/*.sv)) $(MODEL_FILES) $(shell cat rtl/pattern/pattern.f) \
  $(shell cat rtl/chk/pattern_chk.f)

prbs_TOP := tb_prbs
prbs_SOURCES := $(PATTERN_UNIT_SOURCES) dv/unit/prbs/tb_prbs.sv
prbs_VFLAGS := -Wall -Idv/unit/common $(LINT_WAIVERS) dv/unit/prbs/tb_prbs.vlt

spy_TOP := tb_spy
spy_SOURCES := $(PATTERN_UNIT_SOURCES) dv/unit/spy/tb_spy.sv
spy_VFLAGS := -Wall -Idv/unit/common $(LINT_WAIVERS) dv/unit/spy/tb_spy.vlt
