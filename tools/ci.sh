#!/usr/bin/env bash
# Runs the sign-off targets side by side and summarizes them
set -uo pipefail
cd "$(dirname "$0")/.."

targets=${CI_TARGETS:-"lint elab formal test coverage mutants"}
build=${BUILD:-build}
logs=$build/ci
mkdir -p "$logs"
export CI=1 TEST_JOBS=${TEST_JOBS:-4} FORMAL_JOBS=${FORMAL_JOBS:-4} COVERAGE_JOBS=${COVERAGE_JOBS:-4} \
  MUTANT_JOBS=${MUTANT_JOBS:-6}

# Sub-makes run on their own, so that each target keeps its own parallelism,
# and get the build folder back on their command line
unset MAKEFLAGS MFLAGS MAKELEVEL

# The single-threaded ring proof is the longest job, so the other targets
# give way to formal when the cores are all busy
start=$SECONDS
for target in $targets; do
  priority=5
  [ "$target" = formal ] && priority=0
  (
    begin=$SECONDS
    if nice -n "$priority" make --no-print-directory BUILD="$build" "$target" >"$logs/$target.log" 2>&1; then
      echo "PASS $target" >"$logs/$target.status"
    else
      echo "FAIL $target" >"$logs/$target.status"
    fi
    echo "$(cat "$logs/$target.status") ($((SECONDS - begin)) s)"
  ) &
done
wait

status=0
for target in $targets; do
  echo "=== $target"
  grep -E '^(PASS|FAIL|NOTE|RESULT|KNOWN|not run)|: [0-9]+ passed|coverage:|mutants:|elab:|lint:' \
    "$logs/$target.log" | tail -80
  grep -q '^PASS' "$logs/$target.status" 2>/dev/null || status=1
done
for target in $targets; do
  cat "$logs/$target.status" 2>/dev/null || echo "FAIL $target (no status)"
done
echo "ci: done in $((SECONDS - start)) s"
exit $status
