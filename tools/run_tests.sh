#!/usr/bin/env bash
# Run make test targets, at most JOBS at a time, and summarize
set -uo pipefail
cd "$(dirname "$0")/.."

jobs=$1
shift
build=${BUILD:-build}
logs=$build/logs/test
mkdir -p "$logs"

run_one() {
  local target=$1
  local start=$SECONDS
  if make --no-print-directory BUILD="$build" "$target" >"$logs/$target.log" 2>&1; then
    echo "PASS $target ($((SECONDS - start)) s)"
  else
    echo "FAIL $target ($((SECONDS - start)) s, log $logs/$target.log)"
    tail -15 "$logs/$target.log" | sed 's/^/    /'
  fi
}

results=$(mktemp)
for target in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_one "$target" | tee -a "$results" &
done
wait

passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
rm -f "$results"
echo "test: $passed passed, $failed failed"
echo "test: done in $SECONDS s"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
