`verilator_config
// Coverage exclusions, each as a coverage_off line with its reason on the comment line above.
