TESTS += link_rx

LINK_RX_DIR := build/link_rx
LINK_RX_SEEDS := 1 2 3 4 5 6

LINK_RX_SOURCES := rtl/pkg/sey_pkg.sv rtl/prim/sey_tmr_reg.sv rtl/prim/sey_sync.sv \
  rtl/prim/sey_reset_sync.sv $(shell cat rtl/link_rx/link_rx.f rtl/chk/link_rx_chk.f) \
  dv/unit/link_rx/tb_link_rx.sv

# the testbench drives and models with blocking assignments in clocked processes and
# initializes its own state in declarations; the reset synchronizer clears on the
# pin and also gates its output with it, so the pin is both an asynchronous and a
# synchronous reset by design
LINK_RX_VFLAGS := --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-PROCASSINIT -Wno-SYNCASYNCNET \
  --timescale 1ps/1ps --x-initial unique --x-assign unique -Irtl/pkg

# one build, one run per seed (each seed picks its own receive clock phase), then
# the sum of the per-seed results; a failed assertion stops a run before its own
# summary, which then counts as one failure
.PHONY: link_rx
link_rx:
	@mkdir -p $(LINK_RX_DIR)
	@$(SIM_VERILATOR) $(LINK_RX_VFLAGS) --Mdir $(LINK_RX_DIR)/obj --top-module tb_link_rx -o sim \
	  dv/lint/verilator.vlt $(LINK_RX_SOURCES) > $(LINK_RX_DIR)/build.log 2>&1 \
	  || { grep -E '^%(Error|Warning)' $(LINK_RX_DIR)/build.log | head -n 30; \
	       echo "link_rx: build failed"; exit 1; }
	@passed=0; failed=0; \
	for seed in $(LINK_RX_SEEDS); do \
	  log=$(LINK_RX_DIR)/seed$$seed.log; status=0; \
	  timeout 600 $(LINK_RX_DIR)/obj/sim +verilator+rand+reset+2 +verilator+seed+$$seed \
	    > $$log 2>&1 || status=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $$log | tail -n 1 || true); \
	  if [[ -z $$summary ]]; then summary="0 passed, 1 failed"; fi; \
	  read -r p _ f _ <<< "$$summary"; \
	  if [[ $$status -ne 0 && $$f -eq 0 ]]; then f=1; fi; \
	  passed=$$((passed + p)); failed=$$((failed + f)); \
	  echo "seed $$seed: $$(grep -m1 'receive clock phase' $$log || true), $$p passed, $$f failed"; \
	  if [[ $$f -ne 0 ]]; then grep -E 'FAIL|%Error|%Fatal' $$log | head -n 8 | sed 's/^/  /'; fi; \
	done; \
	grep -h '^latency ' $(LINK_RX_DIR)/seed*.log | sort -u > $(LINK_RX_DIR)/latency.txt; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
