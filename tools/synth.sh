#!/usr/bin/env bash
# Synthesis wrapper: synth.sh FILE_LIST TOP SDC OUT_DIR [DEFINES..]
set -eu
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$4"
gatesyn "$here/synth.tcl" "$@" > "$4/synth.log" 2>&1 || { tail -n 40 "$4/synth.log"; exit 1; }
grep -E "FLOW-040|wns|WNS" "$4/synth.log" | tail -n 5 || true
cat "$4/wns.rpt"

# Negative slack fails the run, as does a report without its figure
wns=$(awk '$1 == "wns" && NF == 2 { print $2 }' "$4/wns.rpt")
if ! [[ "$wns" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
  echo "synth $2: no worst negative slack in $4/wns.rpt"
  exit 1
fi
if awk -v w="$wns" 'BEGIN { exit !(w < 0) }'; then
  echo "synth $2: negative slack, wns $wns ps"
  exit 1
fi
