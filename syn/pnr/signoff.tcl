# Signoff timing and routing of a laid-out unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc

set report_dir $::env(PNR_REPORT_DIR)
set worst_count 5

# Format a slack in picoseconds
proc slack_text { path } {
  return [format "%.1f" [get_property $path slack]]
}

# Read the extracted parasitics
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "signoff: $spef is missing, so the routed design cannot be timed"
}
puts "signoff: parasitics from $spef"
read_spef $spef
set_propagated_clock [all_clocks]

set summary [open $report_dir/summary.txt w]
puts $summary "# check corner worst_slack_ps endpoint_paths violating_paths"

foreach corner $::env(CORNERS) {
  set tag [string tolower $corner]

  # Report the worst paths in full
  puts "signoff: corner $corner, worst $worst_count setup and hold paths"
  report_checks -scenes $corner -path_delay max -group_path_count $worst_count \
    -endpoint_path_count 1 -fields {slew capacitance fanout} -digits 1 \
    > $report_dir/setup_$tag.rpt
  report_checks -scenes $corner -path_delay min -group_path_count $worst_count \
    -endpoint_path_count 1 -fields {slew capacitance fanout} -digits 1 \
    > $report_dir/hold_$tag.rpt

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
    puts "signoff: $check $corner worst slack $worst ps, $violating of [llength $paths] endpoints violate"
  }
}

# Count signal nets without wires
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    lappend unrouted [$net getName]
  }
}
puts $summary "nets $signal_nets"
puts $summary "unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $summary "unrouted_net $name"
}
puts "signoff: $signal_nets signal nets, [llength $unrouted] without wires"

# Count placed cells, leaving out fill, decap and tap cells
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macros
  } elseif { ![$master isFiller] && ![$master isEndCap] \
      && ![string match "DECAP*" [$master getName]] && ![string match "TAPCELL*" [$master getName]] } {
    incr cells
  }
}
puts $summary "cells $cells"
puts $summary "macros $macros"
close $summary
puts "signoff: $cells cells and $macros macros"
