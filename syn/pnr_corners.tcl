# worst setup and hold slack of the routed unit at every corner, with the extracted
# parasitics, and apart from them the recovery and removal slack of the reset pins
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
  foreach {check delay group} {setup max {} hold min {} recovery max asynchronous removal min asynchronous} {
    set group_args {}
    if { $group ne "" } {
      set group_args [list -path_group $group]
    }
    set paths [find_timing_paths -path_delay $delay -corner $name {*}$group_args -group_path_count 1 -sort_by_slack]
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
