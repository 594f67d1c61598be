#!/usr/bin/env bash
# Otley-DC formal proofs
#
# Runs the SymbiYosys tasks listed in dv/formal/proofs.list (job file and task per line). A task passes only
# when sby exits 0 and reports PASS; an undecided or failed proof fails the run.
set -u
build_dir=$(realpath -m "${BUILD_DIR:-build/formal}")
list=dv/formal/proofs.list
mkdir -p "$build_dir"
pass=0
fail=0
while read -r job task; do
  [[ -z $job || $job == \#* ]] && continue
  name=$(basename "$job" .sby)_$task
  echo "proving $name"
  log="$build_dir/$name.log"
  rm -rf "${build_dir:?}/$name"
  (cd "dv/formal/$(dirname "$job")" && timeout "${PROOF_TIMEOUT:-1800}" sby -f -d "$build_dir/$name" "$(basename "$job")" "$task") \
    > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$log"; then
    echo "PASS   $name ($(grep -o 'Elapsed clock time.*' "$log" | tail -n 1))"
    pass=$((pass + 1))
  else
    echo "FAIL   $name (exit $rc, see $log)"
    tail -n 5 "$log"
    fail=$((fail + 1))
  fi
done < "$list"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $pass -gt 0 ]
