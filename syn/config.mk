# one configuration for the whole top (make synth) and for a unit wrapper (make pnr UNIT=<unit>)
export PLATFORM = ihp-sg13g2

# design files, checkers left out
SEY_SOURCES = $(filter-out rtl/chk/%,$(shell sed -e '/^\s*$$/d' -e '/^\s*\/\//d' $(SEY_ROOT)/rtl/sey_roc_top.f))
ifeq ($(strip $(UNIT)),)
export DESIGN_NAME = sey_roc_top
export VERILOG_FILES = $(addprefix $(SEY_ROOT)/,$(SEY_SOURCES))
else
# a wrapper may hold more than one unit
SEY_UNITS_control = slow_control monitor
SEY_UNITS_coord = coord selector
SEY_UNIT_LIST = $(foreach unit,$(or $(SEY_UNITS_$(UNIT)),$(UNIT)), \
  $(firstword $(wildcard $(SEY_ROOT)/rtl/$(unit)/$(unit).f $(SEY_ROOT)/rtl/readout/$(unit)/$(unit).f)))
# the configuration reaches every wrapper as one packed port, and the
# timing and aligned rows are tied off in one place
SEY_WRAP_SHARED = sey_wrap_pkg sey_cfg_unpack sey_cfg_pack sey_timing_unpack sey_aligned_unpack
export DESIGN_NAME = sey_$(UNIT)_wrap
export VERILOG_FILES = $(addprefix $(SEY_ROOT)/,$(filter rtl/pkg/% rtl/if/% rtl/prim/%,$(SEY_SOURCES)) \
  $(shell cat $(SEY_UNIT_LIST))) $(foreach file,$(SEY_WRAP_SHARED) $(DESIGN_NAME),$(SEY_ROOT)/syn/wrap/$(file).sv)
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)
export VERILOG_INCLUDE_DIRS = $(SEY_ROOT)/rtl/pkg
export SDC_FILE = $(SEY_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 0
# the flow cannot read the period through the Tcl variable in the SDC
export ABC_CLOCK_PERIOD_IN_PS = 12500

# SRAM macros, blackboxed in synthesis from their Liberty views
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x32_c2_bm_bist RM_IHPSG13_1P_256x48_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_512x16_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)

export PDN_TCL = $(SEY_ROOT)/syn/pdn.tcl

export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
# The hold slack on the macro inputs of the aligner and the coordinate tables
# falls by about 0.25 ns from the global-route estimate to the routed
# parasitics, so these units repair hold to a wider margin.
ifeq ($(UNIT),coord)
export HOLD_SLACK_MARGIN = 0.5
endif
# The aligner's delay-line read path decodes the macro output through XOR
# trees whose long nets, driven by small cells near the 2.5 ns slew limit,
# lost more than 0.8 ns from the global-route estimate to the routed
# parasitics. Its resizer therefore repairs slew to 60% of the limit and aims
# setup at a margin. Its hold margin stays below that of the tables, because
# the read path shares segments with short paths, and a wider margin puts
# delay cells on it.
ifeq ($(UNIT),aligner)
export HOLD_SLACK_MARGIN = 0.35
export SLEW_MARGIN = 40
export SETUP_SLACK_MARGIN = 0.2
endif

# units whose macros are placed by hand (below)
SEY_MACRO_UNITS = latency_buffer event_buffer aligner pattern coord

# the control wrapper brings every link, aligner, monitor and output counter
# out to a port (about 4,460 pins), so its die is sized by the pins at two
# tracks apart on the edge, not by its cells
ifeq ($(UNIT),control)
export DIE_AREA = 0 0 1050 1050
export CORE_AREA = 17.76 18.9 1032.00 1028.16
else ifeq ($(filter $(SEY_MACRO_UNITS),$(UNIT)),)
export CORE_UTILIZATION ?= 25
endif
export PLACE_DENSITY ?= 0.45

# units that are mostly SRAM macros place them by hand, in pairs of rows
# that face a channel for the cells, the pin rows and the ports. The ports
# stay on the sides, next to the channels, because the macros block every
# vertical layer. The core height sets the channel height.
ifneq ($(filter $(SEY_MACRO_UNITS),$(UNIT)),)
export MACRO_PLACEMENT_TCL = $(SEY_ROOT)/syn/macro_place.tcl
export PLACE_PINS_ARGS = -exclude top:* -exclude bottom:*
endif
# eleven tiles, three channels of about 200 um
ifeq ($(UNIT),latency_buffer)
export DIE_AREA = 0 0 1724.64 2778.3
export CORE_AREA = 17.76 18.9 1706.88 2759.4
endif
# eleven ring tiles and four descriptor tiles, four channels of about 180 um
ifeq ($(UNIT),event_buffer)
export DIE_AREA = 0 0 1724.64 2177.28
export CORE_AREA = 17.76 18.9 1706.88 2158.38
endif
# the reduced aligner of four links, two columns and one channel of about 420 um
ifeq ($(UNIT),aligner)
export DIE_AREA = 0 0 1336.32 778.68
export CORE_AREA = 17.76 18.9 1318.56 759.78
endif
# The coordinate tables with the selector, at SEY_COORD_LINKS tables. Eight
# take four columns and one channel of about 400 um. Sixteen take two columns
# either side of a 400 um gap and four channels of about 150 um, because in
# four columns and two channels only the narrow column gaps joined the
# channels. Global routing still overflows with sixteen (see the README).
ifeq ($(UNIT),coord)
SEY_COORD_LINKS ?= 8
export VERILOG_TOP_PARAMS = Links $(SEY_COORD_LINKS)
ifeq ($(SEY_COORD_LINKS),16)
export DIE_AREA = 0 0 1348.80 1731.24
export CORE_AREA = 17.76 18.9 1331.04 1712.34
else
export DIE_AREA = 0 0 1852.80 756.00
export CORE_AREA = 17.76 18.9 1835.04 737.10
endif
endif
# the reduced pattern unit of four links, three pattern tiles and the spy
# tile in two columns, one channel of about 350 um
ifeq ($(UNIT),pattern)
export DIE_AREA = 0 0 1712.16 706.86
export CORE_AREA = 17.76 18.9 1694.40 687.96
export PRE_GLOBAL_ROUTE_TCL = $(SEY_ROOT)/syn/macro_nets.tcl
endif
