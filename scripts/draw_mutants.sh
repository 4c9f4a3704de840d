#!/usr/bin/env bash
# Draw mutant lines from one unit's RTL and append them to the mutant table
set -euo pipefail

if [ $# -lt 3 ] || [ $# -gt 4 ]; then
  echo "usage: $0 <unit> <count> <test> [seed]" >&2
  echo "  unit   sfl_<name>, drawn from rtl/<name>/*.sv" >&2
  echo "  test   the test in dv/tests.mk that must catch every mutant drawn" >&2
  exit 2
fi
unit=$1
count=$2
test_name=$3
seed=${4:-sawfish-$unit}
dir=rtl/${unit#sfl_}
table=dv/mutants/mutants.tsv

[ -d "$dir" ] || { echo "draw: $dir is missing" >&2; exit 1; }
[ -f "$table" ] || { echo "draw: $table is missing" >&2; exit 1; }
make --no-print-directory -s list-tests | tr ' ' '\n' | grep -x "$test_name" > /dev/null || {
  echo "draw: $test_name is not in dv/tests.mk" >&2
  exit 1
}
mapfile -t sources < <(find "$dir" -maxdepth 1 -name '*.sv' | sort)
[ ${#sources[@]} -gt 0 ] || { echo "draw: no RTL in $dir" >&2; exit 1; }

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# List candidate lines with their kind and fault
echo "draw: scanning ${sources[*]}"
awk -f "$(dirname "$0")/mutant_candidates.awk" "${sources[@]}" > "$work/candidates.tsv"

# Leave out lines that already have a row
awk -F'\t' 'NR > 1 && $1 !~ /^#/ { print $3 "\t" $4 }' "$table" | sort -u > "$work/taken.txt"
awk -F'\t' 'FILENAME == ARGV[1] { taken[$1 "\t" $2] = 1; next } !(($1 "\t" $2) in taken)' \
  "$work/taken.txt" "$work/candidates.tsv" > "$work/free.tsv"

# Draw half from control lines and half from data lines, reproducibly
control=$((count / 2))
data=$((count - control))
grep -P '^[^\t]*\t[^\t]*\tcontrol\t' "$work/free.tsv" \
  | shuf -n "$control" --random-source=<(yes "$seed") > "$work/drawn.tsv" || true
grep -P '^[^\t]*\t[^\t]*\tdata\t' "$work/free.tsv" \
  | shuf -n "$data" --random-source=<(yes "$seed") >> "$work/drawn.tsv" || true
drawn=$(wc -l < "$work/drawn.tsv")
echo "draw: $(grep -c . "$work/free.tsv" || true) free candidate lines, drew $drawn of $count"
if [ "$drawn" -lt "$count" ]; then
  echo "draw: WARNING, not enough candidate lines of each kind for $count rows" >&2
fi

# Append rows with fresh ids
last=$(awk -F'\t' 'NR > 1 && $1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
while IFS=$'\t' read -r file line kind old new; do
  last=$((last + 1))
  id=$(printf 'M%03d' "$last")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$test_name" >> "$table"
  echo "draw: $id $file:$line ($kind) $old  ->  $new"
done < "$work/drawn.tsv"
