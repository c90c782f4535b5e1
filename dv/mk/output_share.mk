# output sharing unit test

TESTS += output_share
REGRESS_TESTS += output_share_seed2 output_share_seed3

OUTPUT_SHARE_SOURCES := rtl/pkg/sey_pkg.sv $(sort $(wildcard rtl/if/*.sv)) $(sort $(wildcard rtl/prim/*.sv)) \
  $(MODEL_FILES) $(shell cat $(wildcard rtl/readout/output_share/output_share.f rtl/chk/output_share_chk.f)) \
  dv/unit/output_share/tb_output_share.sv
OUTPUT_SHARE_VFLAGS := -Wall -Idv/unit/output_share $(LINT_WAIVERS) dv/unit/output_share/tb_output_share.vlt

output_share_TOP := tb_output_share
output_share_SOURCES := $(OUTPUT_SHARE_SOURCES)
output_share_VFLAGS := $(OUTPUT_SHARE_VFLAGS)
output_share_PLUSARGS := $(SIM_PLUSARGS) +seed=1

# the same build at other seeds, with a longer random run
$(foreach seed,2 3,$(eval output_share_seed$(seed)_TOP := tb_output_share) \
  $(eval output_share_seed$(seed)_SOURCES := $(OUTPUT_SHARE_SOURCES)) \
  $(eval output_share_seed$(seed)_VFLAGS := $(OUTPUT_SHARE_VFLAGS)) \
  $(eval output_share_seed$(seed)_PLUSARGS := +verilator+seed+$(seed) +verilator+rand+reset+2 \
    +seed=$(seed) +fragments=60000 +saturate))
