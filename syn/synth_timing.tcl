# worst setup paths of a synthesized unit before placement, at the corner of LIB_FILES
# clocks are ideal and only the data paths of the clock group are timed, because the
# reset is not yet buffered and its recovery checks come from the layout
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

set paths [find_timing_paths -path_delay max -path_group clk -group_path_count 1 -sort_by_slack]
if { [llength $paths] == 0 } {
  error "no setup path in the clock group"
}
puts "worst setup slack: [format %.1f [get_property [lindex $paths 0] slack]] ps"
report_checks -path_delay max -path_group clk -group_path_count 3 -endpoint_path_count 1 -digits 1

# the unit's ports carry a 30 % budget, so the register-to-register paths are reported apart
puts "register to register:"
report_checks -path_delay max -from [all_registers] -to [all_registers] -digits 1
