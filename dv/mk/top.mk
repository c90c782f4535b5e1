# top-level tests: one testbench build shared by every test, each test a run of it

TOP_TESTS := top_smoke top_throughput top_latency top_word_errors top_consecutive top_lock_loss \
  top_backpressure top_overload top_truncation top_shadow top_mask_readmit top_orbit_wrap top_bc0_off \
  top_frozen top_reset_core top_reset_rx top_rephase top_rephase_write top_pattern top_trunc_change \
  top_lost_window top_ring_error top_near_edge top_relock_latest top_late_slip top_guard top_seu \
  top_seu_double_copy
TESTS += top_model $(TOP_TESTS)

TOP_BUILD := $(BUILD)/top
TOP_SIM := $(TOP_BUILD)/obj/sim
TOP_SEED ?= 1
# runs at other seeds get their own folder, so that seeds of one test can run side by side
top_run = $(TOP_BUILD)/$(1)$(if $(filter-out 1,$(TOP_SEED)),_seed$(TOP_SEED))
TOP_JOBS ?= 8
# the longest passing run takes about four minutes on a loaded machine
TOP_TIMEOUT ?= 600
TOP_TB := dv/seu/tb_seu_pkg.sv dv/seu/tb_seu_tmr_tap.sv dv/seu/tb_seu_bind.sv dv/top/tb_top_pkg.sv \
  dv/top/tb_link_driver.sv dv/top/tb_fcmd_driver.sv dv/top/tb_i2c_master.sv dv/top/tb_axis_sink.sv \
  dv/top/tb_trig_monitor.sv dv/top/tb_top.sv
TOP_CSOURCES := dv/model/sey_model.c dv/model/sey_model_pattern.c dv/model/sey_model_guard.c \
  dv/model/sey_model_seu.c dv/model/sey_model_dpi.c
# lint owns the warnings of the design, so they do not stop the test build
TOP_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -O3 --threads 1 --timescale 1ps/1ps \
  --x-initial unique --x-assign unique -Irtl/pkg -Idv/top $(LINT_WAIVERS) dv/top/tb_top.vlt
TOP_DEPS := $(wildcard $(shell cat $(FILELIST) $(CHKLIST) 2>/dev/null)) $(MODEL_FILES) $(TOP_TB) $(TOP_CSOURCES) \
  dv/model/sey_model.h dv/model/sey_model_pattern.h dv/model/sey_model_seu.h dv/top/tb_top_pattern.svh \
  dv/top/tb_top_stretch.svh dv/top/tb_top_latency.svh dv/top/tb_top_seu.svh \
  sw/sey_roc_regs.h \
  dv/top/tb_top.vlt $(FILELIST) $(CHKLIST)

$(TOP_SIM): $(TOP_DEPS)
	@mkdir -p $(TOP_BUILD)
	@echo "top: building the testbench in $(TOP_BUILD)"
	@$(VERILATOR) $(TOP_VFLAGS) -f $(FILELIST) -f $(CHKLIST) $(MODEL_FILES) $(TOP_TB) $(addprefix $(ROOT)/,$(TOP_CSOURCES)) \
	  -CFLAGS "-I$(ROOT)/sw -I$(ROOT)/dv/model" -LDFLAGS -lz --top-module tb_top \
	  --output-split 3000 --output-split-cfuncs 3000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
	  --Mdir $(TOP_BUILD)/obj -o sim --build-jobs $(TOP_JOBS) > $(TOP_BUILD)/build.log 2>&1 \
	  || { grep -E '^%(Error|Warning)|error:' $(TOP_BUILD)/build.log | head -n 30; \
	       echo "top: build failed, see $(TOP_BUILD)/build.log"; exit 1; }

.PHONY: top_build
top_build: $(TOP_SIM)

# parallel test runs share one build, so the build is taken under a lock
define top_test
.PHONY: top_$(1)
top_$(1):
	@mkdir -p $$(call top_run,$(1))
	@flock $$(TOP_BUILD)/build.lock $$(MAKE) --no-print-directory top_build
	@cd $$(call top_run,$(1)) && status=0 && { SEY_ROOT=$$(ROOT) timeout $$(TOP_TIMEOUT) ../obj/sim +test=$(1) \
	  +seed=$$(TOP_SEED) +verilator+seed+$$(TOP_SEED) +verilator+rand+reset+2 > run.log 2>&1 || status=$$$$?; } \
	  && cat run.log && grep -qE '^[0-9]+ passed, 0 failed' run.log && [ $$$$status -eq 0 ]
endef

$(foreach test,$(patsubst top_%,%,$(TOP_TESTS)),$(eval $(call top_test,$(test))))

# the reference model's own unit test, against a bitwise CRC and hand-built fragments
.PHONY: top_model
top_model:
	@mkdir -p $(TOP_BUILD)
	@gcc -std=c11 -O2 -Wall -Wextra -Werror -Isw -Idv/model dv/model/sey_model.c dv/model/sey_model_pattern.c \
	  dv/model/sey_model_guard.c dv/model/sey_model_seu.c dv/model/sey_model_test.c -lz -lm -o $(TOP_BUILD)/model_test
	@$(TOP_BUILD)/model_test
