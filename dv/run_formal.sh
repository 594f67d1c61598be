#!/usr/bin/env bash
# Otley-DC formal proofs
#
# Runs the SymbiYosys tasks listed in dv/formal/proofs.list (job file and task per line), several at a time.
# A task passes only when sby exits 0 and reports PASS; an undecided or failed proof fails the run.
set -u
build_dir=$(realpath -m "${BUILD_DIR:-build/formal}")
jobs=${JOBS:-2}
mkdir -p "$build_dir"

prove_one() {
  local job=$1 task=$2
  local name
  name=$(basename "$job" .sby)_$task
  local log="$build_dir/$name.log"
  echo "proving $name"
  rm -rf "${build_dir:?}/$name"
  (cd "dv/formal/$(dirname "$job")" && timeout "${PROOF_TIMEOUT:-1800}" sby -f -d "$build_dir/$name" "$(basename "$job")" "$task") \
    > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$log"; then
    echo "PASS   $name ($(grep -oE 'Elapsed clock time.*\([0-9]+\)' "$log" | tail -n 1))"
  else
    echo "FAIL   $name (exit $rc, see $log)"
  fi
}
export -f prove_one
export build_dir

grep -vE '^\s*(#|$)' dv/formal/proofs.list \
  | xargs -P "$jobs" -L 1 bash -c 'prove_one "$@"' _ \
  | tee "$build_dir/summary.txt"

pass=$(grep -c '^PASS' "$build_dir/summary.txt")
fail=$(grep -c '^FAIL' "$build_dir/summary.txt")
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
