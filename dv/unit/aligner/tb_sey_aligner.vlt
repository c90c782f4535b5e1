`verilator_config

// the unit test drives the shared interfaces for the aligner alone, so the
// members that only other units read or write stay unused here
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*"

// the status interface names its member after the alignment reference; the
// name is only a C++ common word, not a keyword, and the model compiles
lint_off -rule SYMRSVDWORD -file "*rtl/if/sey_align_stat_if.sv"
