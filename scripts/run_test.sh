#!/usr/bin/env bash
# Run one simulation test and record its result
set -uo pipefail

if [ $# -lt 6 ]; then
  echo "usage: $0 <name> <binary> <build status> <result file> <seed> <timeout> [plusargs...]" >&2
  exit 2
fi
name=$1
binary=$2
build_status=$3
result=$4
seed=$5
timeout_s=$6
shift 6
log="${result%.result}.log"
mkdir -p "$(dirname "$result")"
source "$(dirname "$0")/test_errors.sh"

start=$SECONDS
record() {
  local cpu
  # Run times in this shell, because in a command substitution it would see no children
  times > "$log.times"
  cpu=$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); total += part[1] * 60 + part[2] }
    printf "%.1f", total }' "$log.times")
  rm -f "$log.times"
  echo "$1 $2" > "$result"
  echo "test: $name $1 in $((SECONDS - start)) s, $cpu s of processor time ($2)"
}

# Refuse to run without a fresh binary
if [ ! -f "$build_status" ] || [ "$(cat "$build_status")" != "ok" ]; then
  record BUILD-ERROR "no binary, see $(dirname "$build_status")/build.log"
  exit 0
fi
if [ ! -x "$binary" ]; then
  record BUILD-ERROR "binary $binary is missing"
  exit 0
fi

# Run with random initial state and a fixed seed
echo "test: $name running, seed $seed"
rc=0
stopped=0
if [ "${STOP_AT_FIRST_ERROR:-}" = yes ]; then
  # End the run at its first error line. The output is line-buffered so that
  # grep sees the line at once, and its exit closes the pipe on the binary.
  timeout "$timeout_s" stdbuf -oL -eL "$binary" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +seed="$seed" "$@" 2>&1 | tee "$log" | grep -qE "$FIRST_ERROR_PATTERN"
  rc=${PIPESTATUS[0]}
  grep -qE "$FIRST_ERROR_PATTERN" "$log" && stopped=1
else
  timeout "$timeout_s" "$binary" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
    "$@" > "$log" 2>&1 || rc=$?
fi

if [ "$rc" -eq 124 ]; then
  record TIMEOUT "wall-clock limit of ${timeout_s} s, see $log"
elif [ "$stopped" -eq 1 ] && grep -q "WATCHDOG" "$log"; then
  record FAIL "cycle watchdog fired, see $log"
elif [ "$stopped" -eq 1 ]; then
  record FAIL "stopped at the first error, see $log"
elif grep -q "WATCHDOG" "$log"; then
  record FAIL "cycle watchdog fired, see $log"
elif [ "$rc" -ne 0 ]; then
  record FAIL "exit code $rc, see $log"
elif grep -qE "TEST FAILED|%Error|%Fatal" "$log"; then
  record FAIL "error reported, see $log"
elif ! grep -qx "TEST PASSED" "$log"; then
  record FAIL "no TEST PASSED line, see $log"
else
  record PASS "$log"
fi
exit 0
