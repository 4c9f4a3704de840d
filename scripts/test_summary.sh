#!/usr/bin/env bash
# Summarize test results against the known-failing list
set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 <known failing list> <result dir> <test>..." >&2
  exit 2
fi
known_file=$1
result_dir=$2
shift 2
all_tests=" ${ALL_TESTS:-$*} "

declare -A known
status=0

# Read the known-failing list: a test name, then its reason
if [ ! -f "$known_file" ]; then
  echo "summary: $known_file is missing" >&2
  exit 1
fi
while IFS= read -r line || [ -n "$line" ]; do
  case "$line" in ''|'#'*) continue ;; esac
  name=${line%%[[:space:]]*}
  reason=$(echo "${line#"$name"}" | sed 's/^[[:space:]]*//')
  if [ -z "$reason" ]; then
    echo "summary: $known_file lists $name without a reason" >&2
    status=1
  elif [[ "$all_tests" != *" $name "* ]]; then
    echo "summary: $known_file lists $name, which is not a test" >&2
    status=1
  fi
  known[$name]=$reason
done < "$known_file"

# Report every test
passed=0
failed=0
known_failed=0
printf '%-32s %-12s %s\n' "test" "result" "detail"
for name in "$@"; do
  if [ -f "$result_dir/$name.result" ]; then
    read -r result detail < "$result_dir/$name.result"
  else
    result=MISSING
    detail="no result file"
  fi
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
    if [ -n "${known[$name]+set}" ]; then
      detail="WARNING: passes but is listed as known failing; remove it from $known_file"
    fi
  else
    failed=$((failed + 1))
    if [ -n "${known[$name]+set}" ]; then
      detail="known failing: ${known[$name]}"
      result="$result(known)"
      known_failed=$((known_failed + 1))
    else
      status=1
    fi
  fi
  printf '%-32s %-12s %s\n' "$name" "$result" "$detail"
done

# Count the listed failures apart, because they do not fail the run
[ "$known_failed" -eq 0 ] || echo "$known_failed known failing, listed in $known_file"
echo "$passed passed, $((failed - known_failed)) failed"
exit "$status"
