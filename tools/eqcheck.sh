#!/usr/bin/env bash
# Equivalence of one top's routed netlist to its RTL: eqcheck.sh TOP WORK_DIR
set -eu
top=$1
work=$(realpath "$2")
netlist=results/asap7/$top/base/6_final.v
threads=${NUM_CORES:-6}

lib_dir=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/lib/NLDM
libs=()
for group in SEQ_RVT_SS_nldm_220123.lib AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
             OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
libs+=("$lib_dir/fakeram7_256x32.lib" "$lib_dir/fakeregfile_64x64.lib")

if [ ! -s "$work/$netlist" ]; then
  echo "eqcheck $top: no routed netlist $work/$netlist"
  exit 1
fi

# Reference of the RTL, with the macros as library cells compared at their pins
rm -rf "$work/eq"
mkdir -p "$work/eq"
lib_flags=()
for lib in "${libs[@]}"; do lib_flags+=(--lib "$lib"); done
gatesyn ref --top "$top" "${lib_flags[@]}" -D OUS_MACROS --findings "$work/eq/ref.found" \
  -o "$work/eq/ref.v" -f "rtl/$top.f" > "$work/eq/ref.log" 2>&1 || { tail -n 20 "$work/eq/ref.log"; exit 1; }

# eqcheck takes no input in its own folder and no path through a link, so it
# runs in the real work folder with every input below it.
# The control rule is off: it finds no partner of its own in the reference
# for the synchronizer register that drives every clear, and so ends with no
# answer (exit 2) even on a netlist straight from synthesis. Pulses on the
# clock and reset nets are therefore not looked for.
lib_list=$(printf "'%s', " "${libs[@]}")
cat > "$work/eq/job.yaml" <<JOB
input_paths:
  - ['eq/ref.v', 'eq/ref.v.boxes']
  - ['$netlist', 'eq/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
control_rule: off
hints: ['synth/stages']
threads: $threads
budget_wall_s: 3600
report_json: 'eq/report.json'
log_file: 'eq/eqcheck.log'
JOB

set +e
(cd "$work" && eqcheck --config eq/job.yaml) > "$work/eq/run.log" 2>&1
status=$?
set -e
tail -n 5 "$work/eq/run.log"
case $status in
  0) echo "eqcheck $top: equivalent" ;;
  1) echo "eqcheck $top: not equivalent" ;;
  2) echo "eqcheck $top: no answer" ;;
  *) echo "eqcheck $top: could not run (exit $status)" ;;
esac
exit $status
