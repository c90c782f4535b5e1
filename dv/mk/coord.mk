# coordinate tables with the best-stub selector

TESTS += coord

coord_TOP := tb_coord
coord_SOURCES := rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) $(sort $(wildcard rtl/prim/*.sv)) \
  $(MODEL_FILES) $(shell cat $(wildcard rtl/coord/coord.f rtl/chk/coord_chk.f) rtl/selector/selector.f \
  rtl/chk/selector_chk.f) dv/seu/tb_seu_pkg.sv dv/seu/tb_seu_tmr_tap.sv dv/seu/tb_seu_bind.sv \
  dv/unit/coord/tb_coord_pkg.sv dv/unit/coord/tb_coord_tap.sv dv/unit/coord/tb_coord_bind.sv \
  dv/unit/coord/tb_coord.sv
# every voted register of the unit gets an upset tap, and the held code word of the scrubber is
# upset by its name
coord_VFLAGS := -Wall -Idv/unit/coord $(LINT_WAIVERS) dv/unit/coord/tb_coord.vlt +define+SEY_SEU_TAPS \
  +define+COORD_HELD_WORD=dut.held_q
