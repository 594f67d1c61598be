#!/usr/bin/env bash
# Otley-DC synthesis summary: total cells and slack of the flat run, cells per unit of the units run
set -eu
dir=${1:?synthesis output folder}
for file in "$dir/results_flat.txt" "$dir/cells_units.txt"; do
  [ -s "$file" ] || { echo "missing report: $file"; exit 1; }
done
echo "== $(basename "$dir") build"
grep -E '^(cells|registers|worst slack)' "$dir/results_flat.txt"
echo "cells per unit (kept hierarchy):"
awk '/^=== / { module = $2 } / cells$/ { if (module != "" && module != "design") printf "  %-28s %s\n", module, $1; module = "" }' \
  "$dir/cells_units.txt"
