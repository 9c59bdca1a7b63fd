#!/usr/bin/env bash
# Layout of one top: pnr.sh TOP CONFIG WORK_DIR
set -eu
here=$(cd "$(dirname "$0")" && pwd)
top=$1
config=$(realpath "$2")
work=$(realpath -m "$3")
flow=${FLOW_HOME:?FLOW_HOME is not set}
router=$(command -v "${PNR_BIN:-laypnr}") || { echo "pnr: no ${PNR_BIN:-laypnr} on PATH"; exit 1; }
cores=${NUM_CORES:-6}
results=$work/results/asap7/$top/base

# Synthesis, with the stages that guide eqcheck
rm -rf "$work"
mkdir -p "$work/synth" "$results"
SYNTH_STAGES=$work/synth/stages "$here/synth.sh" "rtl/$top.f" "$top" syn/ous.sdc "$work/synth" OUS_MACROS SYNTHESIS

# gatesyn's netlist stands in for the flow's synthesis. Without -o on both
# files the flow would synthesize again with its own tool.
cp "$work/synth/$top.v" "$results/1_2_yosys.v"
cp syn/ous.sdc "$results/1_2_yosys.sdc"

# The flow's own steps run one after another, whatever make -j the caller has
unset MAKEFLAGS MFLAGS MAKELEVEL
start=$(date +%s)
if ! make -f "$flow/Makefile" DESIGN_CONFIG="$config" DESIGN_NAME="$top" WORK_HOME="$work" \
    OPENROAD_EXE="$router" NUM_CORES="$cores" \
    -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish > "$work/flow.log" 2>&1; then
  tail -n 40 "$work/flow.log"
  echo "pnr $top: the flow stopped, see $work/flow.log"
  exit 1
fi
echo "pnr $top: $(( ($(date +%s) - start) / 60 )) min in the flow"
