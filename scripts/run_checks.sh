#!/usr/bin/env bash
# Runs make targets one by one and adds up their pass/fail lines.
# A target without a summary line counts as one check; any target that
# exits non-zero counts as failed.
set -u
build=${BUILD:-build}
mkdir -p "$build/ci"
passed=0
failed=0
failed_targets=()

for target in "$@"; do
  log="$build/ci/$target.log"
  start=$(date +%s)
  make --no-print-directory "$target" >"$log" 2>&1
  status=$?
  took=$(( $(date +%s) - start ))
  summary=$(grep -E '^([A-Za-z-]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
  if [ -n "$summary" ]; then
    p=$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\2/' <<<"$summary")
    f=$(sed -E 's/^([A-Za-z-]+: )?([0-9]+) passed, ([0-9]+) failed.*/\3/' <<<"$summary")
  elif [ "$status" -eq 0 ]; then
    p=1
    f=0
  else
    p=0
    f=1
  fi
  if [ "$status" -ne 0 ] && [ "$f" -eq 0 ]; then
    f=1
  fi
  passed=$((passed + p))
  failed=$((failed + f))
  if [ "$f" -ne 0 ]; then
    failed_targets+=("$target")
    echo "FAIL $target (${took}s), last lines of $log:"
    tail -n 30 "$log"
  else
    echo "ok   $target (${took}s) ${summary}"
  fi
done

if [ "${#failed_targets[@]}" -ne 0 ]; then
  echo "failed targets: ${failed_targets[*]}"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
