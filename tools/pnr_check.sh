#!/usr/bin/env bash
# Otley-DC layout pass criteria
#
# Reads the sign-off figures, the router's log and its DRC report of one build. Every line of the
# figures and of the DRC report must parse, and every figure must be present.
set -u
build=${1:?build name}
work=${2:?flow folder}/flow
reports=$work/reports/asap7/odc_$build/base
logs=$work/logs/asap7/odc_$build/base
status=0
fail() {
  echo "FAIL: $*"
  status=1
}

# Check the sign-off figures
figures=$reports/odc_signoff.txt
if [ ! -s "$figures" ]; then
  fail "no sign-off figures in $figures"
else
  awk -v corners="WC BC" '
    /^slack_(setup|hold) [A-Z]+ -?[0-9.]+ / { slack[$1 " " $2] = $3; next }
    /^(cells|registers|nets|unrouted|constraint_gaps) [0-9]+$/ { count[$1] = $2; next }
    /^utilization [0-9.]+$/ { count[$1] = $2; next }
    { print "FAIL: unparsed sign-off line: " $0; bad = 1 }
    END {
      n = split(corners, corner, " ")
      for (i = 1; i <= n; i++) {
        for (check = 0; check < 2; check++) {
          key = (check ? "slack_hold " : "slack_setup ") corner[i]
          if (!(key in slack)) { print "FAIL: missing " key; bad = 1 }
          else if (slack[key] < 0) { print "FAIL: negative " key " " slack[key] " ps"; bad = 1 }
          else printf "%-18s %10.2f ps\n", key, slack[key]
        }
      }
      split("cells registers utilization nets unrouted constraint_gaps", names, " ")
      for (i = 1; i <= 6; i++) {
        if (!(names[i] in count)) { print "FAIL: missing " names[i]; bad = 1 }
        else printf "%-18s %10s\n", names[i], count[names[i]]
      }
      if (count["unrouted"] != 0) { print "FAIL: " count["unrouted"] " nets without wires"; bad = 1 }
      if (count["constraint_gaps"] != 0) { print "FAIL: constraint gaps, listed in odc_constraint_gaps.txt"; bad = 1 }
      exit bad
    }' "$figures" || status=1
fi

# Check the router: it must have finished, with no violation left in its log or its DRC report
route_log=$logs/5_2_route.log
if [ ! -s "$route_log" ]; then
  fail "no router log $route_log"
else
  grep -q '\[INFO DRT-0198\] Complete detail routing' "$route_log" || fail "the router did not finish"
  last=$(grep -E '\[INFO DRT-0199\] +Number of violations = [0-9]+\.' "$route_log" | tail -n 1 | grep -oE '[0-9]+\.$')
  if [ -z "$last" ]; then
    fail "no violation count in the router log"
  else
    echo "router violations ${last%.}"
    [ "${last%.}" -eq 0 ] || fail "${last%.} router DRC violations"
  fi
fi
drc=$reports/5_route_drc.rpt
if [ ! -f "$drc" ]; then
  fail "no DRC report $drc"
else
  awk '
    /^violation type:/ { count++; next }
    /^[ \t]*(srcs:|bbox = |congestion information:|comment:)/ { next }
    /^[ \t]*$/ { next }
    { print "FAIL: unparsed DRC report line: " $0; bad = 1 }
    END { printf "DRC report entries %d\n", count; if (count) print "FAIL: DRC report lists violations"; exit bad || count }
  ' "$drc" || status=1
fi

# Print the routed wire length and the run time
length=$(grep -oE '"detailedroute__route__wirelength": *[0-9]+' "$logs/5_2_route.json" 2> /dev/null | grep -oE '[0-9]+$')
[ -n "$length" ] && echo "wire length ${length} um" || fail "no wire length in $logs/5_2_route.json"
[ -s "$work/time.txt" ] && cat "$work/time.txt" || fail "no run time"

[ $status -eq 0 ] && echo "layout of $build passes" || echo "layout of $build fails"
exit $status
