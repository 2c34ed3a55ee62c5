#!/usr/bin/env bash
# Verilator and slang lint of the simulation and synthesis builds
set -uo pipefail
cd "$(dirname "$0")/.."

out=build/lint
mkdir -p "$out"
passed=0
failed=0

run() {
  local name=$1
  shift
  if "$@" >"$out/$name.log" 2>&1; then
    echo "PASS lint $name"
    passed=$((passed + 1))
  else
    echo "FAIL lint $name (log $out/$name.log)"
    grep -E '%(Error|Warning)|error:|warning:' "$out/$name.log" | head -20
    failed=$((failed + 1))
  fi
}

verilator_lint() {
  verilator --lint-only -Wall rtl/lint_waivers.vlt "$@"
}

slang_lint() {
  slang -Wextra -Werror -f rtl/lint_slang.f "$@"
}

# Until the top exists, each file is linted alone against the existing part of the list
existing() {
  grep -v '^//' "$1" | while read -r file; do
    [ -f "$file" ] && echo "$file"
  done
}

if [ -f rtl/tmk_top.sv ]; then
  run verilator-sim verilator_lint -f rtl/tmk.f --top-module tmk_top
  run verilator-syn verilator_lint -f syn/tmk_syn.f syn/asap7/fakeram7_bb.sv --top-module tmk_top
  run slang-sim slang_lint -f rtl/tmk.f --top tmk_top
  run slang-syn slang_lint -f syn/tmk_syn.f syn/asap7/fakeram7_bb.sv --top tmk_top
else
  echo "NOTE lint: rtl/tmk_top.sv does not exist, linting each existing module alone"
  existing rtl/tmk.f >"$out/sim.f"
  existing syn/tmk_syn.f >"$out/syn.f"
  for file in $(grep -v '_pkg.sv$' "$out/sim.f"); do
    module=$(basename "$file" .sv)
    run "verilator-sim-$module" verilator_lint -f "$out/sim.f" --top-module "$module"
    run "slang-sim-$module" slang_lint -f "$out/sim.f" --top "$module"
  done
  for file in $(grep -v '_pkg.sv$' "$out/syn.f"); do
    module=$(basename "$file" .sv)
    run "verilator-syn-$module" verilator_lint -f "$out/syn.f" syn/asap7/fakeram7_bb.sv \
      --top-module "$module"
    run "slang-syn-$module" slang_lint -f "$out/syn.f" syn/asap7/fakeram7_bb.sv --top "$module"
  done
fi

# Synthesis RAM mapping at the shapes the design uses, plus the flop fallback
for shape in 1280x72 1280x36 1280x32 256x128 640x16 64x64; do
  depth=${shape%x*}
  width=${shape#*x}
  run "ram-syn-$shape" verilator_lint syn/asap7/tmk_ram_sp.sv syn/asap7/fakeram7_bb.sv \
    --top-module tmk_ram_sp -GDepth="$depth" -GWidth="$width"
done

# Register header
if [ -f sw/tmk_regs.h ]; then
  run regs-header g++ -std=c++17 -Wall -Wextra -Werror -fsyntax-only -Isw dv/unit/regs/header_check.cpp
else
  echo "FAIL lint regs-header: sw/tmk_regs.h is missing"
  failed=$((failed + 1))
fi

echo "lint: $passed passed, $failed failed"
echo "lint: done in $SECONDS s"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
