#!/usr/bin/env bash
# Team tools that CI runs: the simulator and the synthesis read-through
set -u
here=$(cd "$(dirname "$0")" && pwd)
status=0

# Tool names as tools.mk sets them
for variable in SIM_BIN ELAB_BIN; do
  tool=$(sed -n "s/^$variable *:= *//p" "$here/tools.mk")
  if [ -z "$tool" ]; then
    echo "tools.mk sets no $variable"
    status=1
  elif command -v "$tool" >/dev/null; then
    echo "found $tool: $("$tool" --version 2>&1 | head -n 1)"
  else
    # These come with the team's tool installation, from no package registry
    echo "missing $tool, which no package registry provides"
    status=1
  fi
done

exit $status
