#!/usr/bin/env bash
# Runs make targets side by side and adds up their pass/fail lines.
# A mutant table's count line gives one check a row and one failure a
# failed row. A target without a summary line counts as one check; any
# target that exits non-zero counts as failed. CHECK_JOBS targets run at
# once (half the cores by default, because most targets run two simulators
# of their own).
set -u
build=${BUILD:-build}
mkdir -p "$build/ci"
cores=$(nproc 2>/dev/null || echo 2)
jobs=${CHECK_JOBS:-$(( cores / 2 ))}
[ "$jobs" -ge 1 ] || jobs=1

# One target: its log, its exit status and its wall time
run_one() {
  local target=$1
  local log="$build/ci/$target.log"
  local start
  start=$(date +%s)
  make --no-print-directory "$target" >"$log" 2>&1
  echo "$? $(( $(date +%s) - start ))" >"$build/ci/$target.status"
}

# Start targets in the order given while fewer than $jobs run
begin=$(date +%s)
rm -f "$build"/ci/*.status
running=()
for target in "$@"; do
  while [ "${#running[@]}" -ge "$jobs" ]; do
    wait -n 2>/dev/null || true
    still=()
    for pid in "${running[@]}"; do
      kill -0 "$pid" 2>/dev/null && still+=("$pid")
    done
    running=("${still[@]}")
  done
  echo "start $target"
  run_one "$target" &
  running+=("$!")
done
wait

# Verdicts in the order given
passed=0
failed=0
failed_targets=()
for target in "$@"; do
  log="$build/ci/$target.log"
  if [ -f "$build/ci/$target.status" ]; then
    read -r status took <"$build/ci/$target.status"
  else
    status=1
    took=0
    echo "no exit status for $target" >>"$log"
  fi
  counted='^[A-Za-z_-]+: [0-9]+ rows, [0-9]+ killed, [0-9]+ proved, [0-9]+ waived, [0-9]+ failed$'
  summary=$(grep -E "$counted" "$log")
  if [ -n "$summary" ]; then
    # One check a row of every table, and a count line that does not add up fails
    p=0
    f=0
    while read -r rows killed proved waived bad; do
      p=$((p + rows - bad))
      f=$((f + bad))
      if [ $((killed + proved + waived + bad)) -ne "$rows" ]; then
        f=$((f + 1))
      fi
    done < <(sed -E 's/^[A-Za-z_-]+: ([0-9]+) rows, ([0-9]+) killed, ([0-9]+) proved, ([0-9]+) waived, ([0-9]+) failed$/\1 \2 \3 \4 \5/' <<<"$summary")
    summary=$(paste -sd ' ' <<<"$summary")
  else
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
  fi
  if [ "$status" -ne 0 ] && [ "$f" -eq 0 ]; then
    f=1
  fi
  # A target that ran nothing has not passed
  if [ -n "$summary" ] && [ $((p + f)) -eq 0 ]; then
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

echo "wall time $(( $(date +%s) - begin ))s for $# targets, $jobs at once on $cores cores"
if [ "${#failed_targets[@]}" -ne 0 ]; then
  echo "failed targets: ${failed_targets[*]}"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
