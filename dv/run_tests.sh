#!/usr/bin/env bash
# Runs every test target in parallel and prints one summary line.
# Tests named in dv/known_failures.txt are counted as known failures and do not fail the run.
# The wall-clock limit also covers waiting for a testbench build, which can take half an hour.
set -uo pipefail
cd "$(dirname "$0")/.."
build="${BUILD:-build}"
jobs="${JOBS:-$(nproc)}"
mkdir -p "$build/results"
rm -f "$build"/results/*.status

run_one() {
  local target="$1" build="$2"
  local log="$build/results/$target.log"
  local start=$SECONDS
  if timeout 2700 make --no-print-directory "$target" >"$log" 2>&1; then
    echo "pass" >"$build/results/$target.status"
  else
    echo "fail" >"$build/results/$target.status"
  fi
  echo "$target: $(cat "$build/results/$target.status") ($((SECONDS - start)) s)"
}
export -f run_one

printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} "$build"

passed=0
failed=0
known=0
for target in "$@"; do
  status=$(cat "$build/results/$target.status" 2>/dev/null || echo "fail")
  if [ "$status" = "pass" ]; then
    passed=$((passed + 1))
  elif grep -qx "$target" dv/known_failures.txt 2>/dev/null; then
    known=$((known + 1))
    echo "known failure: $target"
    tail -5 "$build/results/$target.log" | sed 's/^/    /'
  else
    failed=$((failed + 1))
    echo "FAILED: $target"
    tail -30 "$build/results/$target.log" | sed 's/^/    /'
  fi
done
echo "$passed passed, $failed failed, $known known failures"
[ "$failed" -eq 0 ]
