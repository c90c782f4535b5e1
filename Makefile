SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
MAKEFLAGS += --no-builtin-rules

ROOT := $(abspath .)
BUILD := build

TOP := sey_roc_top
FILELIST := rtl/sey_roc_top.f
CHKLIST := rtl/sey_roc_chk.f
MODEL_FILES := $(sort $(wildcard dv/models/*.sv))

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

SRAM_MACROS := RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x32_c2_bm_bist RM_IHPSG13_1P_256x48_c2_bm_bist \
  RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_512x16_c2_bm_bist
SRAM_LIBS := $(foreach macro,$(SRAM_MACROS),$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/$(macro)_typ_1p20V_25C.lib)

LINT_WAIVERS := dv/lint/verilator.vlt

# simulation defaults, a fragment may add to them per test
SEED ?= 1
SIM_JOBS ?= 2
SIM_TIMEOUT ?= 1200
VL_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique
SIM_PLUSARGS := +verilator+seed+$(SEED) +verilator+rand+reset+2

# Every test build carries line and user coverage, and each run writes its own file into
# COVERAGE_DATA, so make coverage only merges what make test left. COVERAGE=0 builds without it.
COVERAGE ?= 1
COVERAGE_DATA := $(ROOT)/$(BUILD)/coverage/data
COVERAGE_EXCLUSIONS := $(sort $(wildcard $(ROOT)/dv/coverage/exclusions*.vlt))
ifeq ($(COVERAGE),1)
SIM_VERILATOR := $(ROOT)/dv/coverage/bin/verilator
export COVERAGE_VERILATOR := $(VERILATOR)
export COVERAGE_DATA COVERAGE_EXCLUSIONS
else
SIM_VERILATOR := $(VERILATOR)
endif

.PHONY: all lint lint-verilator lint-slang lint-wrap test regress elab format clean help

all: lint test elab

help:
	@echo "make lint     Verilator -Wall and slang on $(FILELIST), top $(TOP), and slang on every layout wrapper"
	@echo "make test     every test of TESTS in dv/mk/*.mk, then a summary"
	@echo "make regress  the longer runs of REGRESS_TESTS, outside CI, then a summary"
	@echo "make elab     Yosys elaboration checks on $(FILELIST), top $(TOP)"
	@echo "make <test>   one test, built in $(BUILD)/<test>/"
	@echo "make format   Verible formatting of rtl/ and dv/"
	@echo "make formal   every SymbiYosys task in formal/"
	@echo "make coverage the coverage data of make test, 90% of lines and branches per unit"
	@echo "make mutants  the deliberate one-line faults of dv/mutants/mutants.tsv"
	@echo "make synth    full-design synthesis and timing before placement (outside CI)"
	@echo "make pnr      layout of every unit, or of UNIT=<unit> (outside CI)"
	@echo "make gls      the synthesized netlist from X through reset, and top_smoke on it (outside CI)"
	@echo "tests: $(TESTS)"
	@echo "regress: $(REGRESS_TESTS)"

# lint

lint: lint-verilator lint-slang lint-wrap

lint-verilator:
	@mkdir -p $(BUILD)/lint
	@echo "lint: verilator -Wall, top $(TOP)"
	@$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f $(FILELIST) -f $(CHKLIST) \
	  $(MODEL_FILES) > $(BUILD)/lint/verilator.log 2>&1 \
	  || { cat $(BUILD)/lint/verilator.log; echo "lint: verilator failed"; exit 1; }
	@echo "lint: verilator clean"

lint-slang:
	@mkdir -p $(BUILD)/lint
	@echo "lint: slang, top $(TOP)"
	@$(SLANG) --quiet -Werror --top $(TOP) -f $(FILELIST) -f $(CHKLIST) $(MODEL_FILES) \
	  > $(BUILD)/lint/slang.log 2>&1 \
	  || { cat $(BUILD)/lint/slang.log; echo "lint: slang failed"; exit 1; }
	@echo "lint: slang clean"

# each layout wrapper with the files that syn/config.mk gives the flow, the macros from their models
lint-wrap:
	@mkdir -p $(BUILD)/lint
	@echo "lint: slang, every layout wrapper in syn/wrap/"
	@failed=""; for wrap in syn/wrap/sey_*_wrap.sv; do \
	  unit=$$(basename $$wrap _wrap.sv); unit=$${unit#sey_}; \
	  files=$$($(MAKE) -s --no-print-directory -f syn/config.mk --eval='files: ; @echo $$(VERILOG_FILES)' \
	    SEY_ROOT=$(ROOT) UNIT=$$unit files); \
	  $(SLANG) --quiet -Werror --top sey_$${unit}_wrap -Irtl/pkg $$files $(MODEL_FILES) \
	    > $(BUILD)/lint/wrap_$$unit.log 2>&1 || { cat $(BUILD)/lint/wrap_$$unit.log; failed="$$failed $$unit"; }; \
	done; \
	if [[ -n $$failed ]]; then echo "lint: slang failed on wrappers$$failed"; exit 1; fi
	@echo "lint: slang clean on every layout wrapper"

# elaboration

elab:
	@mkdir -p $(BUILD)/elab
	@rm -f $(BUILD)/elab/*.json $(BUILD)/elab/stat.txt
	@echo "elab: yosys, top $(TOP)"
	@ELAB_TOP='$(TOP)' ELAB_FILELIST='$(FILELIST)' ELAB_DIR='$(BUILD)/elab' \
	  ELAB_LIBS='$(SRAM_LIBS)' $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl \
	  > /dev/null 2>&1 \
	  || { grep -E -A12 'error:|ERROR|Warning:' $(BUILD)/elab/yosys.log | head -200; \
	       echo "elab: yosys failed, log in $(BUILD)/elab/yosys.log"; exit 1; }
	@$(PYTHON) syn/elab_check.py $(BUILD)/elab

# tests

# make test and CI run TESTS, make regress the longer runs of REGRESS_TESTS, and COVERAGE_NONE
# names the tests that build no simulation, so make coverage expects no data from them
TESTS :=
REGRESS_TESTS :=
COVERAGE_NONE :=
# testbench builds that a parallel make test starts before any test, and the tests that run on them,
# which start after the tests that need no such build, the longest of them (TESTS_FIRST) first
TEST_BUILDS :=
TESTS_ON_BUILDS :=
TESTS_FIRST :=
include $(sort $(wildcard dv/mk/*.mk))

# A test <t> in TESTS or REGRESS_TESTS whose fragment sets <t>_TOP gets its rule from these
# variables; a fragment may instead write the rule for target <t> itself.
#   <t>_TOP       testbench top module
#   <t>_SOURCES   SystemVerilog sources, paths from the repository root
#   <t>_CSOURCES  C++ sources for DPI-C
#   <t>_LDLIBS    extra link libraries, for example -lz
#   <t>_VFLAGS    extra Verilator flags
#   <t>_PLUSARGS  run-time arguments, default $(SIM_PLUSARGS)
# The simulation runs in $(BUILD)/<t>/ with SEY_ROOT set to the repository root
# ($(ROOT) gives the same path to plusargs).
# Every test, with a rule of its own or not, must print "N passed, M failed".
define sim_rule
.PHONY: $(1)
$(1):
	@NAME='$(1)' TOP_MODULE='$$($(1)_TOP)' SOURCES='$$($(1)_SOURCES)' \
	  CSOURCES='$$($(1)_CSOURCES)' LDLIBS='$$($(1)_LDLIBS)' \
	  VFLAGS='$$(VL_SIM_FLAGS) $$($(1)_VFLAGS)' \
	  PLUSARGS='$$(or $$($(1)_PLUSARGS),$$(SIM_PLUSARGS))' \
	  BUILD_DIR='$$(BUILD)/$(1)' JOBS='$$(SIM_JOBS)' TIMEOUT='$$(SIM_TIMEOUT)' \
	  VERILATOR='$$(SIM_VERILATOR)' bash dv/mk/sim.sh
endef

$(foreach test,$(TESTS) $(REGRESS_TESTS),$(if $($(test)_TOP),$(eval $(call sim_rule,$(test)))))

# the coverage data of a run is named after its test, also when a test calls another
$(TESTS) $(REGRESS_TESTS): export COVERAGE_TEST ?= $@

# every registered target runs through the judge, which never stops make, so
# the summary always sees every result
TEST_RESULTS := $(addprefix $(BUILD)/test/,$(addsuffix .result,$(filter-out $(TESTS_ON_BUILDS),$(TESTS)) \
  $(filter $(TESTS_FIRST),$(TESTS)) $(filter-out $(TESTS_FIRST),$(filter $(TESTS_ON_BUILDS),$(TESTS)))))
REGRESS_RESULTS := $(addprefix $(BUILD)/regress/,$(addsuffix .result,$(REGRESS_TESTS)))

.PHONY: $(TEST_RESULTS) $(REGRESS_RESULTS)
$(TEST_RESULTS) $(REGRESS_RESULTS): %.result:
	@rm -f $(COVERAGE_DATA)/$(notdir $*).*.dat
	@bash dv/mk/judge.sh $(notdir $*) $@ $(MAKE) --no-print-directory $(notdir $*)

test: $(TEST_BUILDS) $(TEST_RESULTS)
	@bash dv/mk/summary.sh $(BUILD)/test dv/known_issues.txt $(TESTS)

regress: $(REGRESS_RESULTS)
	@bash dv/mk/summary.sh $(BUILD)/regress dv/known_issues.txt $(REGRESS_TESTS)

format:
	@verible-verilog-format --inplace $$(find rtl dv -name '*.sv' -not -path '$(BUILD)/*')

clean:
	rm -rf $(BUILD)
