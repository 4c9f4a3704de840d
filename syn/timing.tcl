# Post-synthesis timing report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

source [file join [file dirname [info script]] corners.tcl]
set report_dir $::env(SYNTH_REPORT_DIR)

# Check the constraints themselves
puts "timing: constraint check"
check_setup -verbose > $report_dir/check_setup.rpt

# Time both corners, with one path per endpoint for the summary by unit
set summary [open $report_dir/timing_summary.txt w]
report_corners $summary $report_dir timing 1
close $summary

# Count cells and macros
set cells [get_cells *]
set macros {}
foreach inst $cells {
  set master [get_property $inst ref_name]
  if { [string match "fake*" $master] } {
    lappend macros "$master [get_full_name $inst]"
  }
}
set macros [lsort $macros]
set cell_file [open $report_dir/cells.txt w]
puts $cell_file "cells [llength $cells]"
puts $cell_file "macros [llength $macros]"
foreach macro $macros {
  puts $cell_file "macro $macro"
}
close $cell_file
puts "timing: [llength $cells] cells, [llength $macros] macros"
