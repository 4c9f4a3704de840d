#!/usr/bin/env bash
# Source record of a unit netlist
set -euo pipefail

if [ $# -ne 2 ]; then
  echo "usage: $0 <unit> <build>" >&2
  exit 2
fi
top=$1
build=$2
list=rtl/builds/$build.f

# Find the unit's folder. The LSU top reads every unit, so it takes all of rtl.
source=$(ls rtl/*/"$top".sv 2>/dev/null | head -1 || true)
if [ -z "$source" ]; then
  echo "netlist_source: no rtl/<unit>/$top.sv" >&2
  exit 1
fi
if [ ! -f "$list" ]; then
  echo "netlist_source: no build list $list" >&2
  exit 1
fi
folder=$(dirname "$source")
[ "$folder" != rtl/top ] || folder=rtl

# Hash the build list, the package, the common modules and the unit's folder
digest=$(find "$list" rtl/sfl_pkg.sv rtl/common "$folder" -type f | LC_ALL=C sort -u |
  xargs sha256sum | sha256sum | cut -c1-16)

echo "top $top"
echo "build $build"
echo "sources $digest"
echo "tree $(git describe --always --dirty --abbrev=7 2>/dev/null || echo unknown)"
