#!/usr/bin/env bash
# Merge the litmus outcome counts of all shards
set -uo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 <result dir> <shards> <test>..." >&2
  exit 2
fi
result_dir=$1
shards=$2
shift 2
status=0
table=$result_dir/litmus_outcomes.txt
: > "$table.tmp"

for test in "$@"; do
  # Plain tests report four blocks, atomic tests two
  case "$test" in *_atomic) blocks=2 ;; *) blocks=4 ;; esac
  for n in $(seq "$shards"); do
    name=${test}_shard$n
    log=$result_dir/$name.log
    result=$(cut -d' ' -f1 "$result_dir/$name.result" 2>/dev/null)
    if [ -z "$result" ]; then
      echo "litmus: $name has no result, so its counts are left out" >&2
      status=1
      continue
    fi
    if [ "$result" != PASS ]; then
      echo "litmus: $name $result, see $log" >&2
      status=1
    fi
    if [ ! -f "$log" ]; then
      echo "litmus: $log is missing" >&2
      status=1
      continue
    fi
    found=$(grep -c '^LITMUS .* runs, relaxed outcome ' "$log")
    if [ "$found" -ne "$blocks" ]; then
      echo "litmus: $log reports $found of $blocks blocks" >&2
      status=1
    fi
    grep '^LITMUS ' "$log" | sed "s/^/$test /" >> "$table.tmp"
  done
done

# Sum the counts per test, form and mode
awk '
  {
    key = $1 " " $4 " " $5
    sub(/:$/, "", key)
    if (!(key in seen)) { seen[key] = 1; order[++keys] = key }
    rest = $0
    sub(/^[^:]*: /, "", rest)
    if (rest ~ / runs, relaxed outcome [0-9]+ times, /) {
      split(rest, part, " ")
      runs[key] += part[1]
      relaxed[key] += part[5]
      verdict[key] = part[7]
    } else {
      count = $NF
      sub(/ [0-9]+$/, "", rest)
      if (!((key, rest) in counts)) outcome_list[key] = outcome_list[key] (outcome_list[key] == "" ? "" : SUBSEP) rest
      counts[key, rest] += count
    }
  }
  END {
    printf "%-20s %-6s %-5s %6s %9s %9s  %s\n", "test", "form", "mode", "runs", "relaxed", "forbidden", "outcomes"
    for (k = 1; k <= keys; k++) {
      key = order[k]
      split(key, field, " ")
      n = split(outcome_list[key], names, SUBSEP)
      text = ""
      for (i = 1; i <= n; i++) text = text (i > 1 ? "; " : "") names[i] ": " counts[key, names[i]]
      printf "%-20s %-6s %-5s %6d %9d %9d  %s\n", field[1], field[2], field[3], runs[key], relaxed[key],
        verdict[key] == "forbidden" ? relaxed[key] : 0, text
    }
  }' "$table.tmp" > "$table"
rm -f "$table.tmp"
cat "$table"

# A forbidden outcome fails the run
if awk 'NR > 1 && $6 != 0 { bad = 1 } END { exit !bad }' "$table"; then
  echo "litmus: FAILED, a forbidden outcome was seen" >&2
  status=1
fi
if [ "$status" -eq 0 ]; then echo "litmus: passed, table in $table"; else echo "litmus: FAILED" >&2; fi
exit "$status"
