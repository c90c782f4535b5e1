# top-level tests: one testbench build shared by every test, each test a run of it

TOP_TESTS := top_smoke top_throughput top_latency top_word_errors top_consecutive top_lock_loss \
  top_backpressure top_overload top_truncation top_shadow top_mask_readmit top_orbit_wrap top_bc0_off \
  top_frozen top_reset_core top_reset_rx top_rephase top_rephase_write top_pattern top_trunc_change \
  top_lost_window top_ring_error top_near_edge top_relock_latest top_late_slip top_guard top_reg_midrun \
  top_reg_realign top_shadow_stretch top_orbit_end top_order_slip top_prbs top_spy top_phase_restart \
  top_soak top_link_disabled top_rx_overflow top_coord top_latency_coord top_coord_access top_coord_stretch \
  top_share top_share_single top_throughput_both
TOP_TESTS += top_share_stall top_share_restarts top_share_reset top_share_enable top_align_marker
TOP_TESTS += top_lost_marker top_error_realign top_slip_readmit
# run again at seeds 2 and 3 by make regress, each as top_<test>_seed2 and top_<test>_seed3
# top_ring_error upsets a valid ring word at odd seeds and an empty one at even seeds
TOP_SEEDED_TESTS := top_reg_midrun top_reg_realign top_shadow_stretch top_orbit_end top_order_slip top_prbs top_spy \
  top_phase_restart top_ring_error top_soak top_rx_overflow top_coord top_coord_access top_coord_stretch \
  top_slip_readmit
TOP_EXTRA_SEEDS := 2 3
# the spy test shares its five trigger sources out over seeds 1 to 3, so make test runs all three
TOP_SEEDED_IN_TEST := top_spy_seed2 top_spy_seed3
TESTS += top_model $(TOP_TESTS) $(TOP_SEEDED_IN_TEST)
REGRESS_TESTS += $(filter-out $(TOP_SEEDED_IN_TEST), \
  $(foreach test,$(TOP_SEEDED_TESTS),$(foreach seed,$(TOP_EXTRA_SEEDS),$(test)_seed$(seed))))

# the longest runs start first among the top-level tests; top_coord writes one table and four entries
# of the next over I2C, 260 writes, and took about four minutes of wall time at seed 1 with coverage
TESTS_FIRST += top_spy top_spy_seed2 top_spy_seed3 top_coord top_coord_access top_coord_stretch

TOP_BUILD := $(BUILD)/top
TOP_SIM := $(TOP_BUILD)/obj/sim
TOP_SEED ?= 1
# runs at other seeds get their own folder, so that seeds of one test can run side by side
top_run = $(2)/$(1)$(if $(filter-out 1,$(TOP_SEED)),_seed$(TOP_SEED))
TOP_JOBS ?= 8
# top_spy takes about nine minutes of CPU without coverage for its I2C reads of whole captures, and
# top_spy and top_seu each took about 31 minutes of wall time in a CI run on a machine shared with a
# layout, synthesis and the deep proofs
TOP_TIMEOUT ?= 3000
# extra plusargs of one test; SOAK_ROUNDS sets the length of top_soak for a long run outside CI
TOP_ARGS_soak = $(if $(SOAK_ROUNDS),+soak_rounds=$(SOAK_ROUNDS))
# COORD_I2C_ENTRIES sets the table entries that top_coord writes over I2C
TOP_ARGS_coord = $(if $(COORD_I2C_ENTRIES),+coord_i2c_entries=$(COORD_I2C_ENTRIES))
TOP_TB := dv/seu/tb_seu_pkg.sv dv/seu/tb_seu_tmr_tap.sv dv/seu/tb_seu_bind.sv dv/top/tb_top_pkg.sv \
  dv/top/tb_link_driver.sv dv/top/tb_fcmd_driver.sv dv/top/tb_i2c_master.sv dv/top/tb_axis_sink.sv \
  dv/top/tb_trig_monitor.sv dv/top/tb_top.sv
TOP_CSOURCES := dv/model/sey_model.c dv/model/sey_model_pattern.c dv/model/sey_model_coord.c dv/model/sey_model_guard.c \
  dv/model/sey_model_rx.c dv/model/sey_model_prbs.c dv/model/sey_model_spy.c dv/model/sey_model_seu.c \
  dv/model/sey_model_dpi.c
# lint owns the warnings of the design, so they do not stop the test build
TOP_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -O3 --threads 1 --timescale 1ps/1ps \
  --x-initial unique --x-assign unique -Irtl/pkg -Idv/top $(LINT_WAIVERS) dv/top/tb_top.vlt
TOP_DEPS := $(wildcard $(shell cat $(FILELIST) $(CHKLIST) 2>/dev/null)) $(MODEL_FILES) $(TOP_TB) $(TOP_CSOURCES) \
  dv/model/sey_model.h dv/model/sey_model_pattern.h dv/model/sey_model_rx.h dv/model/sey_model_prbs.h \
  dv/model/sey_model_spy.h dv/model/sey_model_seu.h dv/top/tb_top_pattern.svh dv/top/tb_top_stretch.svh \
  dv/top/tb_top_latency.svh dv/top/tb_top_phase_restart.svh dv/top/tb_top_reg.svh dv/top/tb_top_prbs.svh dv/top/tb_top_spy.svh \
  dv/top/tb_top_seu.svh dv/top/tb_top_soak.svh dv/top/tb_top_link_disabled.svh dv/top/tb_top_rx_overflow.svh \
  dv/top/tb_top_coord.svh dv/top/tb_top_coord_access.svh dv/top/tb_top_coord_stretch.svh dv/top/tb_top_outputs.svh \
  sw/sey_roc_regs.h \
  dv/top/tb_top.vlt $(FILELIST) $(CHKLIST)
TOP_DEPS += dv/top/tb_top_share_common.svh dv/top/tb_top_share_stall.svh dv/top/tb_top_share_restarts.svh \
  dv/top/tb_top_share_reset.svh dv/top/tb_top_share_enable.svh dv/top/tb_top_align_marker.svh
TOP_DEPS += dv/top/tb_top_lost_marker.svh dv/top/tb_top_error_realign.svh dv/top/tb_top_slip_readmit.svh

# one testbench build in <dir>/obj/sim, with extra Verilator flags
define top_build_rule
$(1)/obj/sim: $$(TOP_DEPS)
	@mkdir -p $(1)
	@echo "top: building the testbench in $(1)"
	@$$(SIM_VERILATOR) $$(TOP_VFLAGS) $(2) -f $$(FILELIST) -f $$(CHKLIST) $$(MODEL_FILES) $$(TOP_TB) \
	  $$(addprefix $$(ROOT)/,$$(TOP_CSOURCES)) -CFLAGS "-I$$(ROOT)/sw -I$$(ROOT)/dv/model" -LDFLAGS -lz --top-module tb_top \
	  --output-split 3000 --output-split-cfuncs 3000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  --Mdir $(1)/obj -o sim --build-jobs $$(TOP_JOBS) > $(1)/build.log 2>&1 \
	  || { grep -E '^%(Error|Warning)|error:' $(1)/build.log | head -n 30; \
	       echo "top: build failed, see $(1)/build.log"; exit 1; }
endef

$(TOP_SIM): $(COVERAGE_EXCLUSIONS)
$(eval $(call top_build_rule,$(TOP_BUILD),))

.PHONY: top_build
top_build: $(TOP_SIM)

# parallel test runs share one build, so the build is taken under a lock
#   $(1) test name without top_, $(2) build folder, $(3) its build target
define top_test
.PHONY: top_$(1)
top_$(1):
	@mkdir -p $$(call top_run,$(1),$(2))
	@flock $(2)/build.lock $$(MAKE) --no-print-directory $(3)
	@cd $$(call top_run,$(1),$(2)) && status=0 && { SEY_ROOT=$$(ROOT) timeout $$(TOP_TIMEOUT) ../obj/sim +test=$(1) $$(TOP_ARGS_$(1)) \
	  +seed=$$(TOP_SEED) +verilator+seed+$$(TOP_SEED) +verilator+rand+reset+2 > run.log 2>&1 || status=$$$$?; } \
	  && cat run.log && grep -qE '^[0-9]+ passed, 0 failed' run.log && [ $$$$status -eq 0 ]
endef

$(foreach test,$(patsubst top_%,%,$(TOP_TESTS)),$(eval $(call top_test,$(test),$(TOP_BUILD),top_build)))

define top_seeded_test
.PHONY: $(1)_seed$(2)
$(1)_seed$(2):
	@$$(MAKE) --no-print-directory $(1) TOP_SEED=$(2)
endef

$(foreach test,$(TOP_SEEDED_TESTS),$(foreach seed,$(TOP_EXTRA_SEEDS),$(eval $(call top_seeded_test,$(test),$(seed)))))

# long soak runs of eight rounds at seeds 4 and 5
TOP_SOAK_LONG := top_soak_long_seed4 top_soak_long_seed5
REGRESS_TESTS += $(TOP_SOAK_LONG)
.PHONY: $(TOP_SOAK_LONG)
$(TOP_SOAK_LONG): top_soak_long_seed%:
	@$(MAKE) --no-print-directory top_soak TOP_SEED=$* SOAK_ROUNDS=8 TOP_TIMEOUT=4000

# top_coord with both tables loaded whole over I2C, 512 writes, at seed 4; it took about five minutes
# of wall time
TOP_COORD_LONG := top_coord_long_seed4
REGRESS_TESTS += $(TOP_COORD_LONG)
.PHONY: $(TOP_COORD_LONG)
$(TOP_COORD_LONG): top_coord_long_seed%:
	@$(MAKE) --no-print-directory top_coord TOP_SEED=$* COORD_I2C_ENTRIES=512

# the reference model's own unit test, against a bitwise CRC and hand-built fragments
COVERAGE_NONE += top_model
.PHONY: top_model
top_model:
	@mkdir -p $(TOP_BUILD)
	@gcc -std=c11 -O2 -Wall -Wextra -Werror -Isw -Idv/model dv/model/sey_model.c dv/model/sey_model_pattern.c \
	  dv/model/sey_model_coord.c dv/model/sey_model_guard.c dv/model/sey_model_rx.c dv/model/sey_model_prbs.c dv/model/sey_model_spy.c \
	  dv/model/sey_model_seu.c dv/model/sey_model_test.c -lz -lm -o $(TOP_BUILD)/model_test
	@$(TOP_BUILD)/model_test

# a parallel make test builds each testbench as a job of its own before its runs start, so that the
# unit tests use the other job slots instead of runs that wait on the build lock
$(addprefix $(BUILD)/test/,$(addsuffix .result,$(TOP_TESTS) $(TOP_SEEDED_IN_TEST))): $(TOP_SIM)
TEST_BUILDS += $(TOP_SIM)
TESTS_ON_BUILDS += $(TOP_TESTS) $(TOP_SEEDED_IN_TEST)
