#!/usr/bin/env bash
# Run one SymbiYosys proof and record its result
set -uo pipefail

if [ $# -ne 5 ]; then
  echo "usage: $0 <name> <sby file> <task or -> <timeout> <result file>" >&2
  exit 2
fi
name=$1
sby_file=$2
task=$3
timeout_s=$4
result=$5
mkdir -p "$(dirname "$result")"
work="$(cd "$(dirname "$result")" && pwd)/$(basename "${result%.result}")"
log="$work.log"
[ "$task" = "-" ] && task=""

record() {
  echo "$1 $2 $3" > "$result"
  echo "formal: $name $1 in $2 s ($3)"
}

# Refuse to run without the tools or the proof file
for tool in sby yosys yosys-abc; do
  if ! command -v "$tool" > /dev/null; then
    record ERROR 0 "$tool is not installed"
    exit 0
  fi
done
if [ ! -f "$sby_file" ]; then
  record ERROR 0 "$sby_file is missing"
  exit 0
fi

# Run the proof under a wall-clock limit
echo "formal: $name running, limit $timeout_s s"
start=$(date +%s)
rc=0
# The file lists in a .sby file are relative to its folder
timeout "$timeout_s" bash -c 'cd "$(dirname "$1")" && shift && exec sby "$@"' run "$sby_file" \
  -f -d "$work" "$(basename "$sby_file")" $task > "$log" 2>&1 || rc=$?
seconds=$(( $(date +%s) - start ))

# Only a status of PASS is a proof; an unknown or missing status fails
status=$(awk 'NR == 1 { print $1 }' "$work/status" 2>/dev/null)
if [ "$rc" -eq 124 ]; then
  record TIMEOUT "$seconds" "no result within $timeout_s s, see $log"
elif [ "$status" = PASS ] && [ "$rc" -eq 0 ]; then
  record PASS "$seconds" "$(grep -o 'engine_0 ([^)]*)' "$log" | head -n 1)"
elif [ "$status" = FAIL ]; then
  step=$(grep -oE 'Assert failed in [^ ]+ [^ ]+|counterexample trace[^.]*' "$log" | head -n 1)
  record FAIL "$seconds" "${step:-counterexample}, trace in $work/engine_0"
else
  record ERROR "$seconds" "status ${status:-missing}, exit code $rc, see $log"
fi
