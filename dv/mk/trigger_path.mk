# pattern injector, best-stub selector and latency buffer unit tests

TRIGGER_PATH_TESTS := tb_selector tb_latency_buffer tb_pattern
TESTS += $(TRIGGER_PATH_TESTS)

TRIGGER_PATH_BUILD := $(BUILD)/trigger_path
TRIGGER_PATH_SEED ?= 1
TRIGGER_PATH_VERILATOR ?= $(SIM_VERILATOR)

TRIGGER_PATH_COMMON := dv/lint/verilator.vlt rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) \
  $(sort $(wildcard rtl/prim/*.sv)) $(sort $(wildcard dv/models/*.sv))

TRIGGER_PATH_VFLAGS := --binary --timing --assert -Wall -Irtl/pkg --x-initial unique \
  --build-jobs $(or $(SIM_JOBS),4) \
  --x-assign unique

TRIGGER_PATH_PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(TRIGGER_PATH_SEED)

# a run passes only with a zero exit status and a summary line that reports no failure; a failed
# assertion stops the run before its summary
define trigger_path_test
.PHONY: $(1)
$(1):
	@mkdir -p $$(TRIGGER_PATH_BUILD)/$(1)
	@$$(TRIGGER_PATH_VERILATOR) $$(TRIGGER_PATH_VFLAGS) --Mdir $$(TRIGGER_PATH_BUILD)/$(1)/obj \
	  --top-module $(1) -o sim $$(TRIGGER_PATH_COMMON) \
	  $$(shell cat rtl/$(2)/$(2).f rtl/chk/$(2)_chk.f) dv/unit/$(2)/$(1).vlt \
	  dv/unit/$(2)/$(1).sv > $$(TRIGGER_PATH_BUILD)/$(1)/build.log 2>&1 \
	  || { grep -E '^%(Error|Warning)' $$(TRIGGER_PATH_BUILD)/$(1)/build.log | head -n 30; \
	       echo "$(1): build failed"; exit 1; }
	@status=0; \
	timeout 600 $$(TRIGGER_PATH_BUILD)/$(1)/obj/sim $$(TRIGGER_PATH_PLUSARGS) \
	  > $$(TRIGGER_PATH_BUILD)/$(1)/run.log 2>&1 || status=$$$$?; \
	{ grep -E 'FAIL|%Error|%Fatal' $$(TRIGGER_PATH_BUILD)/$(1)/run.log | head -n 20 || true; }; \
	summary=$$$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$(TRIGGER_PATH_BUILD)/$(1)/run.log | tail -n 1); \
	if [ -z "$$$$summary" ]; then summary="0 passed, 1 failed"; fi; \
	echo "$(1):"; echo "$$$$summary"; \
	case "$$$$summary" in *" 0 failed") test $$$$status -eq 0 ;; *) false ;; esac
endef

$(eval $(call trigger_path_test,tb_selector,selector))
$(eval $(call trigger_path_test,tb_latency_buffer,latency_buffer))
$(eval $(call trigger_path_test,tb_pattern,pattern))
