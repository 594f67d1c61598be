#!/usr/bin/env bash
# Otley-DC synthesis summary
#
# Total cells and slack come from the flat run: the worst slack of report_results (ideal clocks, wires by
# fan-out, before repair) and the slack of note FLOW-040 (with the tool's estimate of the layout).
# Cells per unit come from the units run.
set -eu
dir=${1:?synthesis output folder}
for file in "$dir/results_flat.txt" "$dir/cells_units.txt" "$dir/flat.log"; do
  [ -s "$file" ] || { echo "missing report: $file"; exit 1; }
done
estimate=$(grep -o 'FLOW-040\] .*' "$dir/flat.log" | head -n 1)
[ -n "$estimate" ] || { echo "no FLOW-040 note in $dir/flat.log"; exit 1; }
echo "== $(basename "$dir") build"
grep -E '^(cells|registers|worst slack)' "$dir/results_flat.txt"
echo "layout estimate: ${estimate#FLOW-040] }"
echo "cells per unit (kept hierarchy):"
awk '/^=== / { module = $2 } / cells$/ { if (module != "" && module != "design") printf "  %-28s %s\n", module, $1; module = "" }' \
  "$dir/cells_units.txt"
