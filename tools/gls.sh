#!/usr/bin/env bash
# Otley-DC gate-level simulation of a synthesized netlist
#
# Words: build name, netlist, output folder, then the tests to run. The netlist starts from unknown values
# with the platform's cell models and no timing, and a test passes when the simulator exits 0 and
# the log ends with "N passed, 0 failed", N > 0.
set -uo pipefail
build=${1:?build name}
netlist=${2:?netlist}
out=${3:?output folder}
shift 3
: "${FLOW_HOME:?FLOW_HOME must name the flow scripts}"
command -v poppy > /dev/null || { echo "missing tool: poppy"; exit 1; }
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
models=("$cells"/asap7sc7p5t_*_RVT_TT_*.v "$cells/empty.v")
[ -f "${models[0]}" ] || { echo "no cell models in $cells"; exit 1; }
[ -f "rtl/odc_$build.f" ] || { echo "no file list for build $build"; exit 1; }
params=$(grep -E '^-G' "rtl/odc_$build.f" | tr '\n' ' ')
mkdir -p "$out"

status=0
for test in "$@"; do
  echo "gate-level $test on $build, log in $out/$test.log"
  poppy sim -f dv/gls/files.f $params "$netlist" "${models[@]}" -nospecify --top tb_gls --seed 1 "+TEST=$test" \
    > "$out/$test.log" 2>&1
  code=$?
  closing=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out/$test.log" | tail -n 1)
  if [ $code -eq 0 ] && [[ $closing =~ ^([0-9]+)\ passed,\ 0\ failed ]] && [ "${BASH_REMATCH[1]}" -gt 0 ]; then
    echo "PASS   $build $test  $closing"
  else
    echo "FAIL   $build $test  ${closing:-no closing line (exit $code)}"
    status=1
  fi
done
exit $status
