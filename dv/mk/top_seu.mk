# the SEU campaign runs on a build of its own with an upset tap bound into every voted register,
# because the taps slow every other test several times over; the campaign is split by upset group
# into tests that run side by side on that one build

TOP_SEU_GROUPS := rows desc readback coord tmr fifo
TOP_SEU_SPLIT := $(addprefix top_seu_,$(TOP_SEU_GROUPS))
TOP_SEU_TESTS := $(TOP_SEU_SPLIT) top_seu_double_copy
TESTS += $(TOP_SEU_TESTS)
# the split runs start first among the runs on a testbench build
TESTS_FIRST += $(TOP_SEU_SPLIT)
# each group again at the seeds of make regress
REGRESS_TESTS += $(foreach test,$(TOP_SEU_SPLIT),$(foreach seed,$(TOP_EXTRA_SEEDS),$(test)_seed$(seed)))

TOP_SEU_BUILD := $(BUILD)/top_seu
$(TOP_SEU_BUILD)/obj/sim: $(COVERAGE_EXCLUSIONS)
$(eval $(call top_build_rule,$(TOP_SEU_BUILD),+define+SEY_SEU_TAPS))

.PHONY: top_seu_build
top_seu_build: $(TOP_SEU_BUILD)/obj/sim

# one run of the SEU build, as top_test but with the test and plusargs given apart from the target
#   $(1) target, $(2) test, $(3) plusargs
define top_seu_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(call top_run,$(patsubst top_%,%,$(1)),$$(TOP_SEU_BUILD))
	@flock $$(TOP_SEU_BUILD)/build.lock $$(MAKE) --no-print-directory top_seu_build
	@cd $$(call top_run,$(patsubst top_%,%,$(1)),$$(TOP_SEU_BUILD)) && status=0 && { SEY_ROOT=$$(ROOT) \
	  timeout $$(TOP_TIMEOUT) ../obj/sim +test=$(2) $(3) +seed=$$(TOP_SEED) +verilator+seed+$$(TOP_SEED) \
	  +verilator+rand+reset+2 > run.log 2>&1 || status=$$$$?; } \
	  && cat run.log && grep -qE '^[0-9]+ passed, 0 failed' run.log && [ $$$$status -eq 0 ]
endef

$(foreach group,$(TOP_SEU_GROUPS),$(eval $(call top_seu_test,top_seu_$(group),seu,+seu_group=$(group))))
$(eval $(call top_seu_test,top_seu_double_copy,seu_double_copy,))
$(foreach test,$(TOP_SEU_SPLIT),$(foreach seed,$(TOP_EXTRA_SEEDS),$(eval $(call top_seeded_test,$(test),$(seed)))))

# the FIFO upsets sit in a file of their own that the campaign includes
$(TOP_SIM) $(TOP_SEU_BUILD)/obj/sim: dv/top/tb_top_seu_fifo.svh

# built as a job of its own in a parallel make test, as the top testbench is
$(addprefix $(BUILD)/test/,$(addsuffix .result,$(TOP_SEU_TESTS))): $(TOP_SEU_BUILD)/obj/sim
TEST_BUILDS += $(TOP_SEU_BUILD)/obj/sim
TESTS_ON_BUILDS += $(TOP_SEU_TESTS)
