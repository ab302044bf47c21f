# worst setup paths of a synthesized unit before placement, at the corner of LIB_FILES
# clocks are ideal and only data pins are timed, because resets are not yet buffered
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

puts "worst setup slack: [sta::format_time [sta::worst_slack_cmd max] 1] ps"
puts "total negative slack: [sta::format_time [sta::total_negative_slack_cmd max] 1] ps"
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -digits 1

# the unit's ports carry a 30 % budget, so the register-to-register paths are reported apart
puts "register to register:"
report_checks -path_delay max -from [all_registers] -to [all_registers] -digits 1
