#!/usr/bin/env bash
# Run the mutant rows of the enabled units, each on its own copy of the tree
set -uo pipefail

root=$(pwd)
source "$root/scripts/test_errors.sh"
build_given=${BUILD:-build}
build=$build_given
case "$build" in /*) ;; *) build="$root/$build" ;; esac
out="$build/mutants"
table=dv/mutants/mutants.tsv
enabled_file=dv/mutants/enabled_units.txt
waived_file=dv/mutants/waived.txt
# Run one row per core. The Verilator run of a row takes one core, and the
# C++ compile after it shares the job slots of make -j. Each row in flight
# can take 2 GiB, so the count is capped by the free memory.
memory_jobs=$(awk '/^MemAvailable:/ { print int($2 / 2097152) }' /proc/meminfo)
jobs=${MUTANT_JOBS:-$(nproc)}
if [ -z "${MUTANT_JOBS:-}" ] && [ "${memory_jobs:-0}" -ge 1 ] && [ "$memory_jobs" -lt "$jobs" ]; then
  jobs=$memory_jobs
fi
export CCACHE_DIR=${CCACHE_DIR:-$build/ccache}
max_waived=2

for file in "$table" "$enabled_file" "$waived_file"; do
  [ -f "$file" ] || { echo "mutants: FAILED, $file is missing" >&2; exit 1; }
done

# Read the enabled units, or the units named in MUTANT_UNITS for a trial run, and the waivers
if [ -n "${MUTANT_UNITS:-}" ]; then
  read -ra enabled <<< "$MUTANT_UNITS"
  echo "mutants: trial run of units ${enabled[*]} from MUTANT_UNITS"
else
  mapfile -t enabled < <(grep -vE '^[[:space:]]*(#|$)' "$enabled_file" | awk '{ print $1 }')
fi
declare -A waived=()
while read -r id reason; do
  [ -n "$reason" ] || { echo "mutants: FAILED, waiver of $id has no reason" >&2; exit 1; }
  waived[$id]=$reason
done < <(grep -vE '^[[:space:]]*(#|$)' "$waived_file")
if [ ${#waived[@]} -gt $max_waived ]; then
  echo "mutants: FAILED, ${#waived[@]} waivers, at most $max_waived allowed" >&2
  exit 1
fi

# Check every row and pick those of enabled units
rows=()
line_number=0
while IFS= read -r row || [ -n "$row" ]; do
  line_number=$((line_number + 1))
  [ "$line_number" -eq 1 ] && continue
  case "$row" in ''|'#'*) continue ;; esac
  fields=$(awk -F'\t' '{ print NF }' <<< "$row")
  if [ "$fields" -ne 8 ]; then
    echo "mutants: FAILED, $table line $line_number has $fields fields, not 8" >&2
    exit 1
  fi
  unit=$(cut -f2 <<< "$row")
  for name in "${enabled[@]}"; do
    [ "$name" = "$unit" ] && rows+=("$row")
  done
done < "$table"

if [ ${#enabled[@]} -eq 0 ]; then
  echo "mutants: no unit has joined the mutant run ($enabled_file lists none)"
fi
if [ ${#rows[@]} -eq 0 ]; then
  echo "mutants: the table holds no rows of an enabled unit, so nothing ran"
  echo "mutants: passed only because there is nothing to run"
  exit 0
fi
echo "mutants: ${#rows[@]} rows of units ${enabled[*]}, $jobs at a time"
mkdir -p "$out"

# Copy the product tree without build outputs or git state
copy_tree() {
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git --exclude="./${build#"$root"/}" -cf - . \
    | tar -C "$1" -xf -
}

# Run tests in a tree copy with its build folder inside. Every copy then
# gives the compiler the same paths, so ccache serves what a row left alone.
# A top-level bench is taken compiled from the main build and relinked with
# the row's own LSU library, so only the library is verilated again. The
# library carries no coverage points, because a row reads no coverage, and
# the test stops at its first error.
#
# The library is compiled at -O0, which takes about 30% less processor time
# than -O1 and doubles the run time of a test of a few seconds. The unit
# benches keep -O1, because the LQ unit test runs for most of a minute.
unit_bench_test() {
  [ -d "$root/dv/unit/$1" ]
}

run_in_tree() {
  local tree=$1 tests=$2 log=$3 opt=-O1
  unit_bench_test "$tests" || opt=-O0
  STOP_AT_FIRST_ERROR=yes make -C "$tree" test ONLY="$tests" BUILD=build BENCH_OBJECTS="$build" \
    COVERAGE=no SIM_OPT=$opt SIM_JOBS=2 > "$log" 2>&1
}

test_result() {
  local result
  read -r result _ < "$1/build/tests/$2.result" 2>/dev/null || result=MISSING
  echo "$result"
}

# Prove a row equivalent with its eqy file, which names the product RTL as
# @GOLD@ and the mutated copy as @GATE@
proof_dir=dv/mutants/equivalence
prove_equivalent() {
  local id=$1 dir=$2 config
  config="$root/$proof_dir/$id.eqy"
  if ! command -v eqy > /dev/null; then
    echo "eqy is not installed" > "$dir/proof.log"
    echo "no-result"
    return
  fi
  if [ ! -f "$config" ]; then
    echo "$proof_dir/$id.eqy is missing" > "$dir/proof.log"
    echo "no-result"
    return
  fi
  sed -e "s#@GOLD@#$root/rtl#g" -e "s#@GATE@#$dir/tree/rtl#g" "$config" > "$dir/$id.eqy"
  if (cd "$dir" && timeout "${MUTANT_PROOF_TIMEOUT:-1800}" eqy -f -j1 "$id.eqy") > "$dir/proof.log" 2>&1 &&
     grep -q "DONE (PASS" "$dir/proof.log"; then
    echo "equivalent"
  else
    echo "not-proved"
  fi
}

# Every catching test must pass on the unmutated tree first. They run in the
# main build, which also gives the bench objects that the rows relink, and a
# pass of make test on the same binary is kept. The build folder is named as
# make test named it, because Verilator rebuilds in full when its command
# line changes.
mapfile -t tests < <(printf '%s\n' "${rows[@]}" | cut -f8 | grep -vx eqy | sort -u)
echo "mutants: baseline run of ${tests[*]}"
make -C "$root" test ONLY="${tests[*]}" BUILD="$build_given" KEEP_PASSED=yes > "$out/baseline.log" 2>&1
baseline_failed=0
for test_name in "${tests[@]}"; do
  read -r result _ < "$build/tests/$test_name.result" 2>/dev/null || result=MISSING
  echo "mutants: baseline $test_name $result"
  if [ "$result" != PASS ]; then
    echo "mutants: FAILED, $test_name does not pass without a mutant ($result), see $out/baseline.log" >&2
    baseline_failed=1
  elif grep -qE "$FIRST_ERROR_PATTERN" "$build/tests/$test_name.log"; then
    echo "mutants: FAILED, $test_name prints an error line when it passes, so a row cannot stop at its first error" >&2
    baseline_failed=1
  fi
done
[ "$baseline_failed" -eq 0 ] || exit 1

# Apply one row to its own copy and run its test
run_one() {
  local row=$1 id unit file line kind old new test_name dir current indent result start
  IFS=$'\t' read -r id unit file line kind old new test_name <<< "$row"
  start=$(date +%s)
  dir="$out/$id"
  rm -rf "$dir"
  copy_tree "$dir/tree"
  current=$(sed -n "${line}p" "$dir/tree/$file" 2>/dev/null)
  if [ "$(sed 's/^[[:space:]]*//; s/[[:space:]]*$//' <<< "$current")" != "$old" ]; then
    echo "line-gone" > "$dir/outcome"
  else
    indent=${current%%[![:space:]]*}
    awk -v n="$line" -v text="$indent$new" 'NR == n { print text; next } { print }' \
      "$dir/tree/$file" > "$dir/mutated" && mv "$dir/mutated" "$dir/tree/$file"
    if [ "$test_name" = eqy ]; then
      result=$(prove_equivalent "$id" "$dir")
    else
      run_in_tree "$dir/tree" "$test_name" "$dir/run.log"
      result=$(test_result "$dir/tree" "$test_name")
      cp "$dir/tree/build/tests/$test_name.log" "$dir/test.log" 2>/dev/null || true
    fi
    case "$result" in
      equivalent|not-proved) echo "$result" > "$dir/outcome" ;;
      PASS) echo "survived" > "$dir/outcome" ;;
      FAIL) echo "killed" > "$dir/outcome" ;;
      BUILD-ERROR) echo "build-error" > "$dir/outcome" ;;
      TIMEOUT) echo "timeout" > "$dir/outcome" ;;
      *) echo "no-result" > "$dir/outcome" ;;
    esac
  fi
  rm -rf "$dir/tree"
  echo "mutants: $id $unit $file:$line $(cat "$dir/outcome") in $(( $(date +%s) - start )) s"
}

# Start the rows of unit benches first, because they build in seconds
ordered=()
later=()
for row in "${rows[@]}"; do
  if unit_bench_test "$(cut -f8 <<< "$row")"; then
    ordered+=("$row")
  else
    later+=("$row")
  fi
done
ordered+=("${later[@]}")

for row in "${ordered[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$row" &
done
wait

# Summarize; only a kill by the test counts
killed=0
equivalent=0
bad=0
printf '%s\n' "id	unit	file	line	outcome	test" > "$out/results.tsv"
for row in "${rows[@]}"; do
  IFS=$'\t' read -r id unit file line _ _ _ test_name <<< "$row"
  outcome=$(cat "$out/$id/outcome" 2>/dev/null || echo no-result)
  printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$outcome" "$test_name" >> "$out/results.tsv"
  if [ "$outcome" = killed ]; then
    killed=$((killed + 1))
  elif [ "$outcome" = equivalent ]; then
    equivalent=$((equivalent + 1))
  elif [ "$outcome" = survived ] && [ -n "${waived[$id]+set}" ]; then
    echo "mutants: $id survived, waived: ${waived[$id]}"
  else
    echo "mutants: $id $outcome ($file:$line, test $test_name)" >&2
    bad=$((bad + 1))
  fi
done
echo "mutants: $killed killed and $equivalent proved equivalent of ${#rows[@]}, results in $out/results.tsv"
if [ "$bad" -ne 0 ]; then
  echo "mutants: FAILED, $bad rows neither killed nor waived" >&2
  exit 1
fi
echo "mutants: passed"
