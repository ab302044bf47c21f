`verilator_config
// the shared package declares constants that only other units use
lint_off -rule UNUSEDPARAM -file "*nsy_pkg.sv"
