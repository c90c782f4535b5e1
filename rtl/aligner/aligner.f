rtl/aligner/sey_aligner_span.sv
rtl/aligner/sey_aligner_lane.sv
rtl/aligner/sey_aligner.sv
