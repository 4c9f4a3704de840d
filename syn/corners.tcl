# Slack at each corner

# Format a slack in picoseconds
proc slack_text { path } {
  return [format "%.1f" [get_property $path slack]]
}

# Report the worst paths of every corner and add one summary line per check.
# With endpoints set, also report one setup path per endpoint.
proc report_corners { summary report_dir label endpoints } {
  set worst_count 5
  puts $summary "# check corner worst_slack_ps endpoint_paths violating_paths"

  foreach corner $::env(CORNERS) {
    set tag [string tolower $corner]

    # Report the worst paths in full
    puts "$label: corner $corner, worst $worst_count setup and hold paths"
    report_checks -scenes $corner -path_delay max -group_path_count $worst_count \
      -endpoint_path_count 1 -fields {slew capacitance fanout} -digits 1 \
      > $report_dir/setup_$tag.rpt
    report_checks -scenes $corner -path_delay min -group_path_count $worst_count \
      -endpoint_path_count 1 -fields {slew capacitance fanout} -digits 1 \
      > $report_dir/hold_$tag.rpt

    # Report one path per endpoint
    if { $endpoints } {
      puts "$label: corner $corner, one setup path per endpoint"
      report_checks -scenes $corner -path_delay max -group_path_count 1000000 \
        -endpoint_path_count 1 -format summary -digits 1 \
        > $report_dir/endpoints_$tag.rpt
    }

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
      puts "$label: $check $corner worst slack $worst ps, $violating of [llength $paths] endpoints violate"
    }
  }
}
