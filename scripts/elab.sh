#!/usr/bin/env bash
# Elaborate one build with Yosys and check for latches, loops and bad drivers
set -euo pipefail

if [ $# -ne 3 ]; then
  echo "usage: $0 <file list> <top> <output dir>" >&2
  exit 2
fi
list=$1
top=$2
out=$3
stubs=(rtl/common/macros/synth_stubs/*.v)

command -v yosys >/dev/null || { echo "elab: yosys not found" >&2; exit 1; }
[ -f "$list" ] || { echo "elab: file list $list is missing" >&2; exit 1; }
[ -f "${stubs[0]}" ] || { echo "elab: no macro stubs in rtl/common/macros/synth_stubs" >&2; exit 1; }
mkdir -p "$out"

# Read, flatten and check structure. The detailed loop check follows each
# bit through every cell, so a multi-bit cell that feeds one field of a struct
# back into another is not taken for a loop.
echo "elab: $list, top $top"
status=0
yosys -q -l "$out/yosys.log" -p "
  read_slang -D SYNTHESIS --top $top -F $list ${stubs[*]}
  hierarchy -check -top $top
  proc
  tee -o $out/latches.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
  flatten
  write_rtlil $out/design.il
  tee -o $out/check.txt check -assert -force-detailed-loop-check
  stat
" >/dev/null 2>&1 || status=$?
if [ "$status" -ne 0 ]; then
  echo "elab: FAILED in Yosys, see $out/yosys.log" >&2
  if [ -s "$out/latches.txt" ]; then
    echo "elab: latches:" >&2
    cat "$out/latches.txt" >&2
  fi
  grep -E "ERROR|Warning: (found logic loop|multiple conflicting|Wire .* is used but has no driver)|^ +cell .*dlatch" \
    "$out/yosys.log" | head -40 >&2 || true
  exit 1
fi

# read_slang drives an unassigned variable with x through a $buf, which
# check cannot tell from a driver, so look for those buffers here.
undriven=$(awk '
  /^ *cell /                                  { cell = $2; bad = 0 }
  cell == "$buf" && /connect \\A [0-9]+.x+$/  { bad = 1 }
  cell == "$buf" && /connect \\Y / && bad     { sub(/^ *connect \\Y /, ""); print; bad = 0 }
' "$out/design.il")
if [ -n "$undriven" ]; then
  echo "elab: FAILED, undriven nets:" >&2
  echo "$undriven" | head -40 >&2
  exit 1
fi

grep -E "^ +[0-9]+ +cells$|Number of cells" "$out/yosys.log" | tail -1 | sed 's/^ */elab: /' || true
echo "elab: $list passed (no latch, loop, undriven or multiply driven net)"
