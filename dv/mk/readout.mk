# trigger matcher and event buffer: one testbench build, one run per scenario

MATCHER_BUILD := $(BUILD)/readout/tb
MATCHER_SOURCES := dv/lint/verilator.vlt dv/unit/matcher/tb_matcher.vlt rtl/pkg/sey_pkg.sv \
  $(sort $(wildcard rtl/if/*.sv)) $(sort $(wildcard rtl/prim/*.sv)) $(MODEL_FILES) \
  $(shell cat rtl/readout/trigger_matcher/trigger_matcher.f rtl/readout/event_buffer/event_buffer.f \
    rtl/chk/readout_chk.f) \
  dv/unit/matcher/tb_matcher_pkg.sv dv/unit/matcher/tb_matcher.sv
MATCHER_DEPS := $(MATCHER_SOURCES) dv/unit/matcher/tb_matcher_tests.svh

# test name, scenario, seed
MATCHER_RUNS := \
  matcher_consecutive:consecutive:11 \
  matcher_backpressure:backpressure:12 \
  matcher_resets:resets:13 \
  matcher_credit_close:credit_close:14 \
  matcher_overload:overload:15 \
  matcher_shadow:shadow:16 \
  matcher_ecc:ecc:17 \
  matcher_seu:seu:18 \
  matcher_run_full:run_full:19 \
  matcher_random_1:random:1 \
  matcher_random_2:random:2 \
  matcher_random_3:random:3

TESTS += $(foreach run,$(MATCHER_RUNS),$(word 1,$(subst :, ,$(run))))

$(MATCHER_BUILD)/obj/sim: $(MATCHER_DEPS)
	@mkdir -p $(MATCHER_BUILD)
	@$(SIM_VERILATOR) $(VL_SIM_FLAGS) -Wall -Irtl/pkg -Idv/unit/matcher --timescale 1ns/1ps --build-jobs $(SIM_JOBS) \
	  --Mdir $(MATCHER_BUILD)/obj --top-module tb_matcher -o sim $(MATCHER_SOURCES) \
	  > $(MATCHER_BUILD)/build.log 2>&1 \
	  || { grep -E '^%(Error|Warning)|error:' $(MATCHER_BUILD)/build.log | head -n 30; \
	       echo "matcher: build failed, see $(MATCHER_BUILD)/build.log"; exit 1; }

# the scenarios share one build, so a parallel test run takes a lock around it
.PHONY: matcher_build
matcher_build:
	@mkdir -p $(MATCHER_BUILD)
	@flock $(MATCHER_BUILD)/build.lock $(MAKE) --no-print-directory $(MATCHER_BUILD)/obj/sim

define matcher_run
.PHONY: $(1)
$(1): matcher_build
	@mkdir -p $(BUILD)/$(1)
	@cd $(BUILD)/$(1) && timeout $(SIM_TIMEOUT) $(ROOT)/$(MATCHER_BUILD)/obj/sim \
	  +verilator+rand+reset+2 +verilator+seed+$(3) +test=$(2) 2>&1 | tee run.log
endef

$(foreach run,$(MATCHER_RUNS),$(eval $(call matcher_run,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))),$(word 3,$(subst :, ,$(run))))))

# SymbiYosys on the matcher and event buffer at two links, outside the test list: bounded proofs
# with four credits and with one credit (so that runs of lost events are reached), and covers
.PHONY: formal_readout
formal_readout:
	@mkdir -p $(BUILD)/readout/formal
	sby -f --prefix $(BUILD)/readout/formal/readout formal/readout/readout.sby bmc bmc_runs cover
