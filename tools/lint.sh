#!/usr/bin/env bash
# Verilator and slang lint of the simulation and synthesis builds
set -uo pipefail
cd "$(dirname "$0")/.."

out=${BUILD:-build}/lint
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
    grep -E '%(Error|Warning)|error:|warning:|^FAIL|^  ' "$out/$name.log" | head -20
    failed=$((failed + 1))
  fi
}

verilator_lint() {
  verilator --lint-only -Wall rtl/lint_waivers.vlt "$@"
}

slang_lint() {
  slang -Wextra -Werror -f rtl/lint_slang.f "$@"
}

run verilator-sim verilator_lint -f rtl/tmk.f --top-module tmk_top
run verilator-syn verilator_lint -f syn/tmk_syn.f syn/asap7/fakeram7_bb.sv --top-module tmk_top
run slang-sim slang_lint -f rtl/tmk.f --top tmk_top
run slang-syn slang_lint -f syn/tmk_syn.f syn/asap7/fakeram7_bb.sv --top tmk_top

# The syn runs elaborate every RAM shape of tmk_top, each above 4,096 bits, so only the flop fallback runs alone
run ram-syn-flops verilator_lint syn/asap7/tmk_ram_sp.sv syn/asap7/fakeram7_bb.sv \
  --top-module tmk_ram_sp -GDepth=64 -GWidth=64

# Register header, which g++ fails on when it is missing
run regs-header g++ -std=c++17 -Wall -Wextra -Werror -fsyntax-only -Isw dv/unit/regs/header_check.cpp

# Every unit of the layout flow takes the parameters of its instance in tmk_top
run pnr-params make --no-print-directory pnr-params

echo "lint: $passed passed, $failed failed"
echo "lint: done in $SECONDS s"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
