#!/usr/bin/env bash
# ============================================================================
# elab.sh : Yosys elaboration checks on the whole design
# ============================================================================
# Fails on any latch, combinational loop, undriven or multiply driven net.
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
mkdir -p build/elab
command -v yosys > /dev/null || { echo "elab: yosys not found" >&2; exit 1; }

yosys -q -l build/elab/yosys.log -p "
  read_slang -Irtl/common --unroll-limit=65536 --top svr_imc -f rtl/svr_imc.f;
  hierarchy -check -top svr_imc;
  proc;
  flatten;
  opt_clean;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  check -assert -allow-tbuf;
  stat -width
" > /dev/null
echo "elab: no latch, loop, undriven or multiply driven net"
grep -A3 "Number of cells" build/elab/yosys.log | head -4 || true
