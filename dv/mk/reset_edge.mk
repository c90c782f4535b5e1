TESTS += reset_edge

# the whole top from random state, checked at its first core edge with the reset pin low
reset_edge_TOP := tb_reset_edge
reset_edge_SOURCES := $(shell cat $(FILELIST) $(CHKLIST)) $(MODEL_FILES) dv/gls/tb_reset_edge.sv
reset_edge_VFLAGS := -Wno-fatal -Wno-lint -Wno-style -Irtl/pkg $(LINT_WAIVERS)
