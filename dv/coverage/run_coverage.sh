#!/usr/bin/env bash
# Otley-DC coverage run
#
# Runs a subset of a test list in Verilator, one build per file list, top and
# build, and reports line and branch coverage of the RTL and the cover points.
# The candidates and the reasons for them are given in the verification
# document. The entries run are those of COVERAGE_SUBSET (dv/coverage/subset.list,
# made by dv/coverage/select_subset.py from a run of every candidate), or every
# candidate when COVERAGE_SUBSET is "all". Each build runs its entries as soon
# as it is made, the line build and its entries first, in the job slots of
# dv/slots.sh.
set -u
list=${1:-dv/tests.list}
build_dir=${BUILD_DIR:-build/coverage}
jobs=${JOBS:-2}
cxx_opt=${COVERAGE_CXX_OPT:--O1}
cxx_opt_short=${COVERAGE_CXX_OPT_SHORT:--O0}
line_tests=${COVERAGE_LINE_TESTS:-}
skip_units=${COVERAGE_SKIP_UNITS:-}
skip_tests=${COVERAGE_SKIP_TESTS:-sync_jitter_def sync_jitter_min}
subset=${COVERAGE_SUBSET:-dv/coverage/subset.list}

fail() {
  echo "coverage: $*"
  exit 1
}

# Check the tools and inputs
for tool in verilator verilator_coverage python3 timeout xargs; do
  command -v "$tool" > /dev/null || fail "missing tool: $tool"
done
[ "$subset" = all ] || [ -f "$subset" ] || fail "missing file: $subset"
for file in "$list" dv/coverage/coverage.vlt dv/coverage/odc_cover.sv dv/coverage/odc_cover_timebase.sv \
  dv/coverage/exclusions.txt dv/coverage/coverage_report.py; do
  [ -f "$file" ] || fail "missing file: $file"
done
rm -rf "$build_dir"
mkdir -p "$build_dir/data" "$build_dir/logs" "$build_dir/out" "$build_dir/obj"
# shellcheck source=dv/slots.sh
. "$(dirname "${BASH_SOURCE[0]}")/../slots.sh"
slots_init "$jobs"

# Pick the candidates, then the entries of the subset
candidates="$build_dir/candidates.list"
selected="$build_dir/selected.list"
grep -vE '^\s*(#|$)' "$list" | awk -v line_tests="$line_tests" -v skip_units="$skip_units" \
  -v skip_tests="$skip_tests" '
  BEGIN {
    split(line_tests, names, " ")
    for (i in names) wanted[names[i]] = 1
    split(skip_units, units, " ")
    for (i in units) skipped["dv/unit/" units[i] "/files.f"] = 1
    split(skip_tests, tests, " ")
    for (i in tests) dropped[tests[i]] = 1
  }
  $6 != "-" || ($1 in dropped) { next }
  { for (i = 8; i <= NF; i++) if ($i ~ /^-[GD]/) next }
  $2 == "dv/tb/files.f" { print; next }
  $2 == "dv/line/files.f" && ($1 in wanted) { print; next }
  $4 == "unit" && !($2 in skipped) { print }
' > "$candidates"
for name in $line_tests; do
  grep -q "^$name " "$candidates" || fail "line entry $name is not in $list"
done
if [ "$subset" = all ]; then
  cp "$candidates" "$selected"
else
  names=$(grep -vE '^\s*(#|$)' "$subset")
  for name in $names; do
    grep -q "^$name " "$candidates" || fail "subset entry $name is not a candidate of $list"
  done
  awk 'NR == FNR { if ($0 !~ /^[[:space:]]*(#|$)/) keep[$1] = 1; next } $1 in keep' "$subset" "$candidates" \
    > "$selected"
fi
[ -s "$selected" ] || fail "no test selected from $list"
echo "Selected $(wc -l < "$selected") of $(wc -l < "$candidates") candidates ($(grep -cvE '^\s*(#|$)' "$list") entries of $list)"

# Build each file list, top and build once
build_one() {
  local key=$1 flist=$2 top=$3 build=$4
  local params=""
  if [ "$build" != unit ]; then
    [ -f "rtl/odc_$build.f" ] || { echo "BUILD-FAIL $key: no file list for build $build"; return; }
    params=$(grep -E '^-G' "rtl/odc_$build.f" | tr '\n' ' ')
  fi
  local cover=""
  case "$flist" in
    dv/tb/* | dv/line/*) cover="dv/coverage/odc_cover.sv dv/coverage/odc_cover_timebase.sv" ;;
    dv/unit/timebase/*) cover=dv/coverage/odc_cover_timebase.sv ;;
  esac
  # Compile the builds whose entries take less time than an optimized
  # compile (every testbench but the line and the default top level, which
  # runs the long holdover) without optimization
  local opt=$cxx_opt_short
  case "$flist-$build" in
    dv/line/*) opt=$cxx_opt ;;
    dv/tb/*-default) opt=$cxx_opt ;;
  esac
  echo "build  $key ($opt)"
  local start
  start=$(date +%s)
  # Module functions stay out of line: inlined, the top-level testbench grows
  # twelve-fold and takes ten minutes to convert. They reach module variables,
  # which is safe in procedural testbench code, so IMPURE is waived.
  # Assertions are left out: they run in every entry of make test, and in
  # Verilator they add three quarters to the line run, the longest of this one.
  # Pin the build to its slot's core, which its two compile jobs share
  if ! slot_run verilator --binary --timing --no-assert --coverage-line --coverage-user \
    -fno-inline-funcs -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE \
    --top-module "$top" $params dv/coverage/coverage.vlt -f "$flist" $cover \
    -CFLAGS "$opt" -j 2 --Mdir "$build_dir/obj/$key" > "$build_dir/logs/build_$key.log" 2>&1; then
    echo "BUILD-FAIL $key: see $build_dir/logs/build_$key.log"
    return 1
  fi
  echo "built  $key in $(($(date +%s) - ${SLOT_T0:-$start})) s"
}
export -f build_one
export build_dir cxx_opt cxx_opt_short

# The line build first, because its entry is the longest
awk '{ k = $2; gsub(/[\/.]/, "_", k); print ($2 ~ /^dv\/line\//) ? 0 : 1, k "-" $3 "-" $4, $2, $3, $4 }' \
  "$selected" | sort -u | sort -k1,1n -s | cut -d' ' -f2- > "$build_dir/builds.list"

# Run each entry against its build
run_one() {
  local name=$1 flist=$2 top=$3 build=$4 seed=$5 start=$6 expect=$7
  shift 7
  local key=${flist//[\/.]/_}-$top-$build
  local log="$build_dir/logs/$name.log" args=() arg
  for arg in "$@"; do
    case "$arg" in
      +OUTDIR=*) args+=("+OUTDIR=$build_dir/out/$name") ;;
      @*) ;;
      *) args+=("$arg") ;;
    esac
  done
  if [ ! -x "$build_dir/obj/$key/V$top" ]; then
    printf '%-6s %-5s %-34s %s\n' FAIL "$expect" "$name" "build $key failed"
    return
  fi
  echo "start  $name"
  local t0
  t0=$(date +%s)
  slot_run timeout "${TEST_TIMEOUT:-1800}" "$build_dir/obj/$key/V$top" +verilator+seed+"$seed" \
    +verilator+coverage+file+"$build_dir/data/$build-$name.dat" "${args[@]}" > "$log" 2>&1
  local rc=$?
  local closing
  closing=$(grep -E '^[A-Za-z_]*:? *[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  local verdict=FAIL
  if [ $rc -eq 0 ] && [[ $closing =~ ([0-9]+)\ passed,\ 0\ failed ]] && [ "${BASH_REMATCH[1]}" -gt 0 ]; then
    verdict=PASS
  fi
  [ $rc -eq 124 ] && closing="time-out"
  printf '%-6s %-5s %-34s %s\n' "$verdict" "$expect" "$name" \
    "${closing:-no closing line (exit $rc)} [$(($(date +%s) - ${SLOT_T0:-$t0})) s]"
}
export -f run_one

# Each build, then its entries (the line entries first); the builds run side by side
echo "Building $(wc -l < "$build_dir/builds.list") testbench builds and running $(wc -l < "$selected") entries" \
  "with $jobs jobs"
build_start=$(date +%s)
while read -r key flist top build; do
  (
    build_one "$key" "$flist" "$top" "$build" | tee -a "$build_dir/builds.txt"
    awk -v f="$flist" -v t="$top" -v b="$build" '$2 == f && $3 == t && $4 == b' "$selected" \
      | xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _
  ) &
done < "$build_dir/builds.list" | tee "$build_dir/summary.txt"
wait
echo "Builds and runs took $(($(date +%s) - build_start)) s"
if grep -q '^BUILD-FAIL' "$build_dir/builds.txt"; then
  fail "a build failed"
fi
must_pass=$(grep -cE '^PASS +pass ' "$build_dir/summary.txt")
must_fail=$(grep -cE '^FAIL +pass ' "$build_dir/summary.txt")
known_fail=$(grep -cE '^FAIL +known ' "$build_dir/summary.txt")
echo "$must_pass passed, $must_fail failed, $known_fail known issues failing"

# Merge per build and over all builds, with an lcov trace of each for viewers
datas=()
for build in $(awk '{ print $4 }' "$selected" | sort -u) merged; do
  if [ "$build" = merged ]; then
    inputs=("$build_dir"/data/*.dat)
  else
    inputs=("$build_dir"/data/"$build"-*.dat)
  fi
  [ -f "${inputs[0]}" ] || fail "no coverage data for build $build"
  verilator_coverage --write "$build_dir/$build.dat" "${inputs[@]}" \
    > "$build_dir/logs/merge_$build.log" 2>&1 || fail "merging the data of $build failed"
  verilator_coverage --write-info "$build_dir/$build.info" "$build_dir/$build.dat" \
    >> "$build_dir/logs/merge_$build.log" 2>&1 || fail "writing the trace of $build failed"
  datas+=(--data "$build=$build_dir/$build.dat")
done

# Report against the targets
python3 dv/coverage/coverage_report.py "${datas[@]}" --exclusions dv/coverage/exclusions.txt \
  | tee "$build_dir/report.txt"
report_rc=${PIPESTATUS[0]}
echo "Coverage run took $(($(date +%s) - build_start)) s"

[ "$must_fail" -eq 0 ] || fail "$must_fail coverage runs failed"
[ "$report_rc" -eq 0 ] || fail "coverage below target or cover points missed"
echo "coverage: pass"
