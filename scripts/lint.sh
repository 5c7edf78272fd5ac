#!/usr/bin/env bash
# ============================================================================
# lint.sh : Verilator -Wall and slang on the shipped build
# ============================================================================
# The shipped build is rtl/svr_imc.f with the behavioural RAM models. The
# checker modules of rtl/svr_chk.f are linted with it. Waivers live in the
# RTL as lint_off comments, each with its reason beside it.
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/lint

for tool in verilator slang; do
  command -v "$tool" > /dev/null || { echo "lint: $tool not found" >&2; exit 1; }
done

echo "lint: verilator -Wall (design)"
verilator --lint-only -Wall -Irtl/common --top-module svr_imc -f rtl/svr_imc.f

# Checker modules take whole interface structs and read only the fields they
# check, so unused inputs are waived for them, and only for them.
echo "lint: verilator -Wall (design and checkers, unused checker inputs waived)"
verilator --lint-only -Wall -Wno-UNUSEDSIGNAL --assert -Irtl/common --top-module svr_imc \
  -f rtl/svr_imc.f -f rtl/svr_chk.f

# slang runs its default and extra groups. A default arm in a fully covered
# case is kept on purpose, so that an illegal encoding still drives known
# values, and that warning is waived.
echo "lint: slang -Wextra (design and checkers)"
slang --top svr_imc -Irtl/common -f rtl/svr_imc.f -f rtl/svr_chk.f \
  --error-limit 50 -Wextra -Wno-case-redundant-default 2>&1 | tee build/lint/slang.log
grep -q "Build succeeded: 0 errors, 0 warnings" build/lint/slang.log || {
  echo "lint: slang reported warnings or errors" >&2; exit 1; }
echo "lint: clean"
