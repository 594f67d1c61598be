#!/usr/bin/env bash
# Otley-DC equivalence of a routed netlist with its RTL
#
# Words: build name, file list, routed netlist, stages folder of its synthesis, output folder.
# The checker refuses inputs in its working folder and paths through links, so it runs in the real
# output folder with its inputs one folder below. Only exit 0 passes.
set -euo pipefail
build=${1:?build name}
file_list=${2:?file list}
netlist=${3:?routed netlist}
stages=${4:?stages folder}
out=${5:?output folder}
: "${FLOW_HOME:?FLOW_HOME must name the flow scripts}"
for tool in gatesyn eqcheck; do
  command -v $tool > /dev/null || { echo "missing tool: $tool"; exit 1; }
done

rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"

# Write the reference from the RTL
echo "reference of $build from $file_list"
gatesyn ref --top odc_top -f "$file_list" -o "$out/in/ref.v" --findings "$out/in/ref.found" > "$out/ref.log" 2>&1 \
  || { tail -n 20 "$out/ref.log"; exit 1; }

# Stop on findings that the job below does not cover
# An x of the reference stays free, so the netlist must agree whatever value it takes.
if grep -vE '^(wire|file|module|memory|x) ' "$out/in/ref.found"; then
  echo "reference findings that the job does not cover"
  exit 1
fi

# Read the cells from the slow-corner libraries of the platform
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  found=$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib* | head -n 1)
  [ -n "$found" ] || { echo "no slow-corner library for $group"; exit 1; }
  libs+=("'$found'")
done

cat > "$out/job.yaml" << JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'odc_top'
verilog_design2_top: 'odc_top'
liberty_files: [$(IFS=,; echo "${libs[*]}")]
mode: replace
golden_x: free
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
budget_wall_s: 1800
threads: 2
report_json: report.json
JOB

# Prove the netlist equal to the reference
echo "equivalence of the routed $build netlist, log in $out/eqcheck.log"
start=$(date +%s)
set +e
(cd "$out" && eqcheck --config job.yaml > eqcheck.log 2>&1)
code=$?
set -e
echo "equivalence_seconds $(($(date +%s) - start))"
grep -o 'Verdict: .*' "$out/eqcheck.log" | cut -c1-120 || true
if [ $code -ne 0 ]; then
  echo "equivalence of $build fails (exit $code)"
  exit 1
fi
echo "equivalence of $build passes"
