#!/usr/bin/env bash
# Otley-DC test runner
#
# Each line of the list: name file-list top build seed random-start expect [plusargs...]
#   build        unit (no build parameters) or a build whose parameters are the -G lines of rtl/odc_<build>.f
#   random-start "-" or MODULE:N to start MODULE from random state N
#   expect       pass, or known for a listed known issue that must not fail the run
# A test passes when the simulator exits 0 and the log ends with "N passed, 0 failed", N > 0.
set -u
list=${1:?test list}
build_dir=${BUILD_DIR:-build/test}
jobs=${JOBS:-2}
: "${SIM:?SIM must name the simulator command}"
mkdir -p "$build_dir"

run_one() {
  local name=$1 flist=$2 top=$3 build=$4 seed=$5 start=$6 expect=$7
  shift 7
  local log="$build_dir/$name.log" params="" init=""
  if [ "$build" != unit ]; then
    [ -f "rtl/odc_$build.f" ] || { printf '%-6s %-5s %-34s %s\n' FAIL "$expect" "$name" "no file list for build $build"; return; }
    params=$(grep -E '^-G' "rtl/odc_$build.f" | tr '\n' ' ')
  fi
  if [ "$start" != "-" ]; then
    init=${SIM_RANDINIT//\{SEED\}/${start#*:}}
    init=${init//\{MODULE\}/${start%%:*}}
  fi

  echo "start  $name"
  timeout "${TEST_TIMEOUT:-900}" $SIM -f "$flist" $params $init --top "$top" --seed "$seed" "$@" > "$log" 2>&1
  local rc=$?
  local closing
  closing=$(grep -E '^[A-Za-z_]*:? *[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  local verdict=FAIL
  if [ $rc -eq 0 ] && [[ $closing =~ ([0-9]+)\ passed,\ 0\ failed ]] && [ "${BASH_REMATCH[1]}" -gt 0 ]; then
    verdict=PASS
  fi
  [ $rc -eq 124 ] && closing="time-out"
  printf '%-6s %-5s %-34s %s\n' "$verdict" "$expect" "$name" "${closing:-no closing line (exit $rc)}"
}
export -f run_one
export build_dir

echo "Running tests from $list with $jobs jobs"
grep -vE '^\s*(#|$)' "$list" \
  | xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ \
  | tee "$build_dir/summary.txt"

must_pass=$(grep -cE '^PASS +pass ' "$build_dir/summary.txt")
must_fail=$(grep -cE '^FAIL +pass ' "$build_dir/summary.txt")
known_fail=$(grep -cE '^FAIL +known ' "$build_dir/summary.txt")
known_pass=$(grep -cE '^PASS +known ' "$build_dir/summary.txt")
echo "Known issues: $known_fail still failing, $known_pass now passing"
echo "$must_pass passed, $must_fail failed"
[ "$must_fail" -eq 0 ] && [ "$must_pass" -gt 0 ]
