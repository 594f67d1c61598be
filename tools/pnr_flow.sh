#!/usr/bin/env bash
# Otley-DC layout on the stock flow
#
# Words: build name, synthesized netlist, output folder, flow config, sign-off script.
# The flow runs whole from a fresh folder, because each call of its make redoes every stage anyway.
set -euo pipefail
build=${1:?build name}
netlist=$(realpath "${2:?netlist}")
out=${3:?output folder}
config=$(realpath "${4:?flow config}")
signoff=$(realpath "${5:?sign-off script}")
: "${FLOW_HOME:?FLOW_HOME must name the flow scripts}"
laypnr=$(command -v laypnr) || { echo "missing tool: laypnr"; exit 1; }

rm -rf "$out/flow"
mkdir -p "$out/flow"
work=$(realpath "$out/flow")
flow=(make -f "$FLOW_HOME/Makefile" "DESIGN_CONFIG=$config" "ODC_BUILD=$build" "ODC_NETLIST=$netlist"
  "OPENROAD_EXE=$laypnr" "WORK_HOME=$work")

# Run every stage to the final layout
echo "layout of $build on laypnr, log in $work/flow.log"
start=$(date +%s)
if ! "${flow[@]}" > "$work/flow.log" 2>&1; then
  tail -n 30 "$work/flow.log"
  echo "layout of $build failed"
  exit 1
fi
echo "layout_seconds $(($(date +%s) - start))" > "$work/time.txt"
cat "$work/time.txt"

# Time both corners and count the routing on the final layout
echo "sign-off figures of $build, log in $work/signoff.log"
if ! "${flow[@]}" run "RUN_SCRIPT=$signoff" RUN_LOG_NAME_STEM=odc_signoff > "$work/signoff.log" 2>&1; then
  tail -n 30 "$work/signoff.log"
  echo "sign-off script of $build failed"
  exit 1
fi
