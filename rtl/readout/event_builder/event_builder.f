rtl/readout/event_builder/sey_event_builder.sv
