# formal harnesses of the readout: every SymbiYosys task, and the same properties in simulation

# the deep bounded proofs take longer than CI allows and run only on request
FORMAL_DEEP_FILES := $(sort $(wildcard formal/*/*_deep.sby))
FORMAL_FILES := $(filter-out $(FORMAL_DEEP_FILES),$(sort $(wildcard formal/*/*.sby)))
FORMAL_JOBS ?= 2
# the limit allows for a machine shared with make test, which CI runs beside it
FORMAL_TIMEOUT ?= 3000
FORMAL_DEEP_TIMEOUT ?= 2700

.PHONY: formal formal_deep
formal:
	@bash formal/run_sby.sh $(BUILD)/formal $(FORMAL_JOBS) $(FORMAL_TIMEOUT) $(FORMAL_FILES)

formal_deep:
	@bash formal/run_sby.sh $(BUILD)/formal_deep $(FORMAL_JOBS) $(FORMAL_DEEP_TIMEOUT) \
	  $(FORMAL_DEEP_FILES)

# The harnesses run in Verilator at random on fixed seeds, once with four credits and once with
# one, so that the immediate and the concurrent form of every property are checked.
FORMAL_SIM_BUILD := $(BUILD)/formal_readout_sim
FORMAL_SIM_CREDITS := 4 1
FORMAL_SIM_SEEDS := 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16
FORMAL_SIM_SOURCES := dv/lint/verilator.vlt dv/unit/formal_readout/tb_formal_readout.vlt \
  rtl/pkg/sey_pkg.sv rtl/if/sey_timing_if.sv rtl/if/sey_cfg_if.sv rtl/if/sey_row_if.sv \
  rtl/if/sey_ring_if.sv rtl/if/sey_ebuf_if.sv rtl/if/sey_return_if.sv rtl/prim/sey_secded_enc.sv rtl/prim/sey_secded_dec.sv \
  rtl/prim/sey_tmr_reg.sv rtl/prim/sey_ram_1p.sv \
  formal/readout/RM_IHPSG13_1P_64x64_c2_bm_bist.sv formal/readout/RM_IHPSG13_1P_256x64_c2_bm_bist.sv \
  $(shell cat rtl/readout/trigger_matcher/trigger_matcher.f rtl/readout/event_buffer/event_buffer.f) \
  formal/readout/sey_readout_formal.sv formal/readout/sey_ebuf_formal.sv \
  formal/readout/sey_matcher_formal.sv \
  dv/unit/formal_readout/tb_formal_readout.sv
FORMAL_SIM_BINARIES := $(foreach credits,$(FORMAL_SIM_CREDITS),$(FORMAL_SIM_BUILD)/credits$(credits)/obj/sim)

TESTS += formal_readout_sim

$(FORMAL_SIM_BUILD)/credits%/obj/sim: $(FORMAL_SIM_SOURCES)
	@mkdir -p $(FORMAL_SIM_BUILD)/credits$*
	@$(SIM_VERILATOR) $(VL_SIM_FLAGS) -Wall -Irtl/pkg --timescale 1ns/1ps --build-jobs $(SIM_JOBS) \
	  --Mdir $(FORMAL_SIM_BUILD)/credits$*/obj --top-module tb_formal_readout -GCredits=$* -o sim \
	  $(FORMAL_SIM_SOURCES) > $(FORMAL_SIM_BUILD)/credits$*/build.log 2>&1 \
	  || { grep -E '^%(Error|Warning)|error:' $(FORMAL_SIM_BUILD)/credits$*/build.log | head -n 30; \
	       echo "formal_readout_sim: build failed, see $(FORMAL_SIM_BUILD)/credits$*/build.log"; exit 1; }

.PHONY: formal_readout_sim
formal_readout_sim: $(FORMAL_SIM_BINARIES)
	@bash dv/unit/formal_readout/run_seeds.sh $(FORMAL_SIM_BUILD) $(SIM_TIMEOUT) \
	  $(foreach credits,$(FORMAL_SIM_CREDITS),$(foreach seed,$(FORMAL_SIM_SEEDS),$(credits):$(seed))) \
	  | tee $(FORMAL_SIM_BUILD)/run.log
