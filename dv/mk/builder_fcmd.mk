# event builder and fast command unit tests

TESTS += fast_cmd event_builder

BUILDER_FCMD_COMMON := rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) $(sort $(wildcard rtl/prim/*.sv))

fast_cmd_TOP := tb_fast_cmd
fast_cmd_SOURCES := $(LINT_WAIVERS) dv/unit/fast_cmd/tb_fast_cmd.vlt $(BUILDER_FCMD_COMMON) \
  $(shell cat rtl/fast_cmd/fast_cmd.f rtl/chk/fast_cmd_chk.f) dv/unit/fast_cmd/tb_fast_cmd.sv
fast_cmd_VFLAGS := -Wall -Irtl/pkg

event_builder_TOP := tb_event_builder
event_builder_SOURCES := $(LINT_WAIVERS) dv/unit/event_builder/tb_event_builder.vlt \
  $(BUILDER_FCMD_COMMON) $(shell cat rtl/readout/event_builder/event_builder.f rtl/chk/event_builder_chk.f) \
  dv/unit/event_builder/tb_event_builder.sv
event_builder_CSOURCES := dv/unit/event_builder/tb_event_builder_crc.c
event_builder_LDLIBS := -lz
event_builder_VFLAGS := -Wall -Irtl/pkg -Idv/unit/common

# both units with their checkers, linted inside their testbenches; the testbenches
# upset one copy of a triplicated register by forcing an array element, which slang flags
.PHONY: lint_builder_fcmd
lint_builder_fcmd:
	$(VERILATOR) --lint-only --timing -Wall -Irtl/pkg --top-module tb_fast_cmd $(fast_cmd_SOURCES)
	$(VERILATOR) --lint-only --timing -Wall -Irtl/pkg -Idv/unit/common --top-module tb_event_builder $(event_builder_SOURCES)
	$(SLANG) --quiet -Irtl/pkg -Wno-bad-procedural-force --top tb_fast_cmd \
	  $(filter %.sv,$(fast_cmd_SOURCES))
	$(SLANG) --quiet -Irtl/pkg -Idv/unit/common -Wno-bad-procedural-force --top tb_event_builder \
	  $(filter %.sv,$(event_builder_SOURCES))
