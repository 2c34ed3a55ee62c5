#!/usr/bin/env bash
# Run the mutant table rows of joined units, each on its own copy of the tree
#
# A row is killed only when its test fails by an assertion, a MISMATCH or a
# WATCHDOG report. A build error, a crash or a wall-clock time-out is no kill.
set -uo pipefail
cd "$(dirname "$0")/.."

table=dv/mutants/table.tsv
joined=dv/mutants/joined.txt
build=${BUILD:-build}
out=$build/mutants
jobs=${MUTANT_JOBS:-2}
limit=${MUTANT_TIMEOUT:-1800}
mkdir -p "$out"

# Rows start by their test's build time, the longest first, so that no long
# build is left to run alone at the end
first=${MUTANT_FIRST:-unit-lbuf unit-sel unit-agg unit-tcache unit-mesh unit-post unit-regs unit-remap}
units=$(grep -v '^#' "$joined" | tr -s ' \n' ' ')
rows=$(awk -F'\t' -v units=" $units " -v only=" ${MUTANT_ROWS:-} " -v first="$first" '
  BEGIN { count = split(first, order, " "); for (i = 1; i <= count; i++) rank[order[i]] = i }
  /^#/ || $1 == "id" || NF < 9 { next }
  only != "  " && !index(only, " " $1 " ") { next }
  index(units, " " $2 " ") { print (($8 in rank) ? rank[$8] : count + 1), $1 }' "$table" |
  sort -s -n -k1,1 | cut -d' ' -f2)
if [ -z "$rows" ]; then
  echo "FAIL mutants: no table rows for the joined units ($units)"
  echo "mutants: 0 passed, 1 failed"
  exit 1
fi

run_row() {
  local id=$1
  local row file line old new target status copy log
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ _ file line _ old new target status <<<"$row"
  # A removed row stays in the table with its reason and is not run, also
  # when its file is gone
  if [ -n "$row" ] && [[ "$status" == removed* ]]; then
    echo "$id removed $file:$line"
    return
  fi
  if [ -z "$row" ] || [ ! -f "$file" ]; then
    echo "$id line-gone ${file:-row missing}"
    return
  fi
  copy=$out/$id
  log=$out/$id.log
  rm -rf "$copy"
  mkdir -p "$copy"

  # Copy the tree without its build folders
  tar --exclude=./build --exclude="./$(realpath -m --relative-to=. "$build")" --exclude=./.git \
    -cf - . | tar -C "$copy" -xf -

  # Apply the fault to the copy only
  if ! python3 formal/equiv/mutate.py "$id" "$copy/$(dirname "$file")" >/dev/null; then
    echo "$id line-gone $file:$line"
    return
  fi

  # The caller's BUILD reaches this make through MAKEFLAGS, and would put every
  # copy in one build folder, so each copy gets its own on the command line
  # The test may carry make variables, for example test-top HARNESS_ONLY=name for one
  # top-level row, whose log lands in the harness log folder
  local words
  read -r -a words <<<"$target"
  timeout "$limit" make -C "$copy" --no-print-directory BUILD=build "${words[@]}" >"$log" 2>&1
  local code=$?
  local logs=("$log")
  [ -d "$copy/build/logs/test" ] && logs+=("$copy"/build/logs/test/*.log)
  [ -d "$copy/build/harness/logs" ] && logs+=("$copy"/build/harness/logs/*.log)
  if [ "$code" -eq 0 ]; then
    result=survived
  elif [ "$code" -eq 124 ]; then
    result=timeout
  elif grep -qE 'Assertion failed|MISMATCH|WATCHDOG' "${logs[@]}"; then
    result=killed
  elif grep -qE '^%Error|BUILD FAILED|: error:|Exiting due to' "${logs[@]}"; then
    result=build-error
  else
    result=crash
  fi
  [ "$result" = survived ] && [[ "$status" == waived* ]] && result=waived
  # Proved equivalent by the formal target that the status names
  [ "$result" = survived ] && [[ "$status" == equivalent* ]] && result=equivalent
  # A listed survivor is reported as a known issue and does not fail the run
  [ "$result" = survived ] && [[ "$status" == known* ]] && result=known-survivor
  echo "$id $result $file:$line $target"
}

results=$out/results.txt
: >"$results"
for id in $rows; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_row "$id" | tee -a "$results" &
done
wait

accepted=$(grep -cE ' (killed|waived|equivalent|removed|known-survivor) ' "$results")
other=$(grep -vcE ' (killed|waived|equivalent|removed|known-survivor) ' "$results")
for kind in killed survived timeout build-error crash line-gone waived equivalent removed \
  known-survivor; do
  count=$(grep -c " $kind " "$results")
  [ "$count" -eq 0 ] || echo "mutants: $count $kind"
done
echo "mutants: $accepted passed (killed, waived, proved equivalent, removed or listed), $other failed"
[ "$other" -eq 0 ]
