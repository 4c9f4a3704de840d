#!/usr/bin/env bash
# Layout report check
set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 <pnr work folder> <top>" >&2
  exit 2
fi
dir=$1
top=$2
logs=$dir/logs/asap7/$top/base
summary=$dir/signoff/summary.txt
route_metrics=$logs/5_2_route.json
failed=0

fail() {
  echo "pnr: FAILED, $*"
  failed=1
}

# Find every report
for report in "$summary" "$route_metrics" "$dir/run_seconds"; do
  if [ ! -s "$report" ]; then
    echo "pnr: FAILED, $report is missing or empty" >&2
    exit 1
  fi
done
echo "pnr: reading $summary and $route_metrics"

# Check setup and hold slack at each corner
for check in setup hold; do
  for corner in WC BC; do
    line=$(awk -v check=$check -v corner=$corner '$1 == check && $2 == corner' "$summary")
    if [ -z "$line" ]; then
      fail "no $check line for corner $corner"
      continue
    fi
    read -r _ _ slack paths violating <<< "$line"
    if ! [[ $slack =~ ^-?[0-9]+(\.[0-9]+)?$ && $paths =~ ^[0-9]+$ && $violating =~ ^[0-9]+$ ]]; then
      fail "cannot parse the $check line for corner $corner: $line"
    elif [ "$paths" -eq 0 ]; then
      fail "no $check path was timed at corner $corner"
    elif awk -v slack="$slack" 'BEGIN { exit !(slack < 0) }'; then
      fail "$check slack $slack ps at corner $corner, $violating of $paths endpoints violate"
    else
      echo "pnr: $check slack $slack ps at corner $corner"
    fi
  done
done

# Check the routing
field() {
  awk -v name="$1" '$1 == name { print $2; found = 1 } END { exit !found }' "$summary"
}
nets=$(field nets || true)
unrouted=$(field unrouted || true)
if ! [[ $nets =~ ^[0-9]+$ && $unrouted =~ ^[0-9]+$ ]] || [ "$nets" -eq 0 ]; then
  fail "cannot parse the net counts in $summary"
elif [ "$unrouted" -ne 0 ]; then
  fail "$unrouted of $nets signal nets are not routed"
else
  echo "pnr: all $nets signal nets routed"
fi

# Check the router's DRC count against its violation list
drc=$(jq -r '.["detailedroute__route__drc_errors"] // empty' "$route_metrics" 2>/dev/null || true)
drc_report=$dir/reports/asap7/$top/base/5_route_drc.rpt
listed=$(grep -c "^violation type" "$drc_report" 2>/dev/null || true)
if ! [[ $drc =~ ^[0-9]+$ ]]; then
  fail "no DRC count in $route_metrics"
elif [ ! -f "$drc_report" ]; then
  fail "$drc_report is missing"
elif [ "$listed" -ne "$drc" ]; then
  fail "the router counts $drc DRC violations but $drc_report lists $listed"
elif [ "$drc" -ne 0 ]; then
  fail "$drc DRC violations after detailed routing"
else
  echo "pnr: no DRC violation after detailed routing"
fi

# Report the size and run time
cells=$(field cells || true)
macros=$(field macros || true)
seconds=$(cat "$dir/run_seconds")
tree=$(cat "$dir/tree" 2>/dev/null || echo unknown)
echo "pnr: $top has $cells cells and $macros macros, layout of tree $tree took $((seconds / 60)) min"

if [ $failed -ne 0 ]; then
  echo "pnr: FAILED, $top does not meet every layout check" >&2
  exit 1
fi
echo "pnr: passed, $top meets every layout check"
