#!/usr/bin/env bash
# Otley-DC mutant run
#
# Table columns (tab separated): id file line class old new test joined waiver
# Each joined mutant is applied to a copy of the tree and run against its test. A mutant is killed when the
# test fails at run time (a failed check, an assertion or the cycle watchdog). A mutant that does not build,
# or whose line no longer holds the old text, fails the run: its row must leave the table.
set -u
table=${1:?mutant table}
build_dir=$(realpath -m "${BUILD_DIR:-build/mutants}")
jobs=${JOBS:-2}
: "${SIM:?}" "${SIM_ELAB:?}"
root=$(pwd)
mkdir -p "$build_dir"

run_mutant() {
  local id=$1 file=$2 line=$3 class=$4 old=$5 new=$6 test=$7 waiver=$8
  local tree="$build_dir/$id"
  rm -rf "$tree" && mkdir -p "$tree"
  cp -r "$root/rtl" "$root/dv" "$tree/"

  # Apply the fault to the copy
  if [ "$(sed -n "${line}p" "$tree/$file")" != "$old" ]; then
    echo "GONE     $id $file:$line no longer holds the drawn text"
    return
  fi
  NEW="$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW"]; next } { print }' "$tree/$file" > "$tree/mutant.sv"
  mv "$tree/mutant.sv" "$tree/$file"

  # Find the test and check that the mutant builds
  local entry
  entry=$(grep -E "^$test[[:space:]]" "$root/dv/tests.list" | head -n 1)
  if [ -z "$entry" ]; then
    echo "NOTEST   $id test $test is not in the test list"
    return
  fi
  read -r _ flist top _ <<< "$entry"
  if ! (cd "$tree" && $SIM_ELAB -f "$flist" --top "$top" > elab.log 2>&1); then
    echo "NOBUILD  $id $file:$line"
    return
  fi

  # Run the catching test on the mutant
  echo "$entry" > "$tree/one.list"
  if (cd "$tree" && BUILD_DIR=run JOBS=1 dv/run_tests.sh one.list > run.log 2>&1); then
    if [ "$waiver" != "-" ]; then
      echo "WAIVED   $id $file:$line ($waiver)"
    else
      echo "SURVIVED $id $file:$line $class by $test"
    fi
  else
    echo "KILLED   $id $file:$line by $test"
  fi
}
export -f run_mutant
export build_dir root

echo "Running joined mutants from $table with $jobs jobs"
grep -vE '^\s*(#|$)' "$table" | awk -F '\t' '$8 == "yes"' \
  | while IFS=$'\t' read -r id file line class old new test joined waiver; do
      printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$class" "$old" "$new" "$test" "$waiver"
    done \
  | xargs -0 -n 8 -P "$jobs" bash -c 'run_mutant "$@"' _ \
  | tee "$build_dir/summary.txt"

killed=$(grep -c '^KILLED' "$build_dir/summary.txt")
waived=$(grep -c '^WAIVED' "$build_dir/summary.txt")
bad=$(grep -cvE '^(KILLED|WAIVED|Running)' "$build_dir/summary.txt")
echo "$killed killed, $waived waived, $bad survived or broken"
echo "$((killed + waived)) passed, $bad failed"
[ "$bad" -eq 0 ] && [ $((killed + waived)) -gt 0 ]
