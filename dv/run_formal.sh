#!/usr/bin/env bash
# Otley-DC formal proofs
#
# Runs every SymbiYosys job under dv/formal. A job passes only when sby exits 0 and reports PASS;
# an undecided or failed proof fails the run.
set -u
build_dir=$(realpath -m "${BUILD_DIR:-build/formal}")
mkdir -p "$build_dir"
pass=0
fail=0
for job in dv/formal/*/*.sby; do
  [ -e "$job" ] || continue
  name=$(basename "$job" .sby)
  echo "proving $name"
  log="$build_dir/$name.log"
  (cd "$(dirname "$job")" && timeout "${PROOF_TIMEOUT:-1200}" sby -f --prefix "$build_dir/$name" "$(basename "$job")") \
    > "$log" 2>&1
  rc=$?
  # Every task must end in PASS
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$log" && ! grep -qE 'DONE \((FAIL|UNKNOWN|ERROR|TIMEOUT)' "$log"; then
    echo "PASS   $name"
    pass=$((pass + 1))
  else
    echo "FAIL   $name (exit $rc, see $log)"
    tail -n 5 "$log"
    fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed"
[ $fail -eq 0 ] && [ $pass -gt 0 ]
