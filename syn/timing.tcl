# Post-synthesis timing report

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_dir $::env(SYNTH_REPORT_DIR)
set worst_count 5

# Format a slack in picoseconds
proc slack_text { path } {
  return [format "%.1f" [get_property $path slack]]
}

# Check the constraints themselves
puts "timing: constraint check"
check_setup -verbose > $report_dir/check_setup.rpt

set summary [open $report_dir/timing_summary.txt w]
puts $summary "# check corner worst_slack_ps endpoint_paths violating_paths"

foreach corner $::env(CORNERS) {
  set tag [string tolower $corner]

  # Report the worst paths in full
  puts "timing: corner $corner, worst $worst_count setup and hold paths"
  report_checks -scenes $corner -path_delay max -group_path_count $worst_count \
    -endpoint_path_count 1 -fields {slew capacitance fanout} -digits 1 \
    > $report_dir/setup_$tag.rpt
  report_checks -scenes $corner -path_delay min -group_path_count $worst_count \
    -endpoint_path_count 1 -fields {slew capacitance fanout} -digits 1 \
    > $report_dir/hold_$tag.rpt

  # Report one path per endpoint, for the summary by unit
  puts "timing: corner $corner, one setup path per endpoint"
  report_checks -scenes $corner -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -format summary -digits 1 \
    > $report_dir/endpoints_$tag.rpt

  # Record the worst slack of each check
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -scenes $corner -path_delay $delay \
      -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack]
    if { [llength $paths] == 0 } {
      puts $summary "$check $corner none 0 0"
      continue
    }
    set violating 0
    foreach path $paths {
      if { [get_property $path slack] < 0 } {
        incr violating
      }
    }
    set worst [slack_text [lindex $paths 0]]
    puts $summary "$check $corner $worst [llength $paths] $violating"
    puts "timing: $check $corner worst slack $worst ps, $violating of [llength $paths] endpoints violate"
  }
}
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
