# worst setup and hold slack of the routed unit at every corner, with the extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics in $spef"
}
read_spef $spef

if { ![info exists ::env(CORNERS)] || [llength $::env(CORNERS)] == 0 } {
  error "no corners in CORNERS"
}
set out [open $::env(REPORTS_DIR)/pnr_corners.txt w]
foreach name $::env(CORNERS) {
  set line "corner $name"
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $name -group_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      error "no $check path at corner $name"
    }
    set slack [get_property [lindex $paths 0] slack]
    append line " $check [format %.1f $slack]"
  }
  puts $out $line
  puts $line
}
close $out
