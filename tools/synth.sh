#!/usr/bin/env bash
# Synthesis wrapper: synth.sh FILE_LIST TOP SDC OUT_DIR [DEFINES..]
set -eu
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$4"
gatesyn "$here/synth.tcl" "$@" > "$4/synth.log" 2>&1 || { tail -n 40 "$4/synth.log"; exit 1; }
grep -E "FLOW-040|wns|WNS" "$4/synth.log" | tail -n 5 || true
cat "$4/wns.rpt"
