# PRBS checker and spy unit tests

TESTS += prbs spy

PATTERN_UNIT_SOURCES := rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) \
  $(sort $(wildcard rtl/prim/*.sv)) $(MODEL_FILES) $(shell cat rtl/pattern/pattern.f) \
  $(shell cat rtl/chk/pattern_chk.f)

prbs_TOP := tb_prbs
prbs_SOURCES := $(PATTERN_UNIT_SOURCES) dv/unit/prbs/tb_prbs.sv
# the testbench unrolls into one large file whose default -Os compile takes most of the test's time, so
# it is split and compiled at -O1, which the short run does not notice
prbs_VFLAGS := -Wall -Idv/unit/common $(LINT_WAIVERS) dv/unit/prbs/tb_prbs.vlt --output-split 3000 \
  --output-split-cfuncs 3000 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

spy_TOP := tb_spy
spy_SOURCES := $(PATTERN_UNIT_SOURCES) dv/unit/spy/tb_spy.sv
spy_VFLAGS := -Wall -Idv/unit/common $(LINT_WAIVERS) dv/unit/spy/tb_spy.vlt
