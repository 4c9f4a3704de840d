# Signoff timing and routing of a laid-out unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_1_fill.sdc

source [file join [file dirname [info script]] .. corners.tcl]
set report_dir $::env(PNR_REPORT_DIR)

# Read the extracted parasitics
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "signoff: $spef is missing, so the routed design cannot be timed"
}
puts "signoff: parasitics from $spef"
read_spef $spef
set_propagated_clock [all_clocks]

# Time both corners
set summary [open $report_dir/summary.txt w]
report_corners $summary $report_dir signoff 0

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
