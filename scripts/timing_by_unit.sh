#!/usr/bin/env bash
# Worst setup slack per unit instance
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 <OpenSTA report_checks -format summary file>" >&2
  exit 2
fi
report=$1
[ -s "$report" ] || { echo "timing_by_unit: $report is missing or empty" >&2; exit 1; }

# Group paths by the first level of an instance path. A path belongs to the
# unit of its endpoint, or of its startpoint when it ends at a port, and to
# "top" when neither is inside a unit.
awk '
  function unit_of(pin,   inst) {
    if (pin !~ /\//) return "top"
    inst = pin
    sub(/\/[^\/]*$/, "", inst)
    if (match(inst, /^u_[A-Za-z0-9_]+[.\/]/)) return substr(inst, 1, RLENGTH - 1)
    return "top"
  }

  /^Startpoint +Endpoint +Slack/ || /^-+$/ || /^ *$/ { next }
  NF >= 5 && $2 ~ /^\(/ && $4 ~ /^\(/ && $NF ~ /^-?[0-9]+(\.[0-9]+)?$/ {
    unit = unit_of($3)
    if (unit == "top") unit = unit_of($1)
    slack = $NF + 0
    paths[unit]++
    if (slack < 0) violating[unit]++
    if (!(unit in worst) || slack < worst[unit]) {
      worst[unit] = slack; start[unit] = $1; end[unit] = $3
    }
    parsed++
    next
  }
  { printf "timing_by_unit: unparsed line %d: %s\n", NR, $0 > "/dev/stderr"; bad = 1 }

  END {
    if (bad) exit 1
    if (!parsed) { print "timing_by_unit: no paths in the report" > "/dev/stderr"; exit 1 }
    printf "timing_by_unit: %d endpoints in %s\n", parsed, FILENAME
    printf "%-12s %10s %9s %9s  %s\n", "unit", "slack_ps", "endpoints", "violating", "worst path"
    fflush()
    sorter = "sort -k2,2g"
    for (unit in worst) {
      printf "%-12s %10.1f %9d %9d  %s -> %s\n", unit, worst[unit], paths[unit], violating[unit] + 0, \
        start[unit], end[unit] | sorter
    }
    close(sorter)
  }
' "$report"
