#!/usr/bin/env bash
# ============================================================================
# run_formal.sh : hazard-order proof, covers and planted faults
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
out=build/formal

fail() {
  echo "formal: FAIL: $*" >&2
  exit 1
}

# The bounded run at the larger size also needs bitwuzla
tools=(sby yosys yosys-abc yosys-smtbmc yices-smt2 verilator)
[ "${1:-}" = large ] && tools+=(bitwuzla)
for tool in "${tools[@]}"; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done

# ============================================================================
# Reduced packages
# ============================================================================
# The table takes its sizes from the shared package, so each proof reads a
# copy with five constants replaced and every other line unchanged.
reduce_pkg() {
  local dir=$1 rd=$2 rd_w=$3 wr=$4 wr_w=$5 changed
  mkdir -p "$dir"
  sed -E \
    -e "s/^(\s*localparam int unsigned NumRdTrk\s*=\s*)[^;]+;.*$/\1$rd;/" \
    -e "s/^(\s*localparam int unsigned RdTrkW\s*=\s*)[^;]+;.*$/\1$rd_w;/" \
    -e "s/^(\s*localparam int unsigned NumWrTrk\s*=\s*)[^;]+;.*$/\1$wr;/" \
    -e "s/^(\s*localparam int unsigned WrTrkW\s*=\s*)[^;]+;.*$/\1$wr_w;/" \
    -e "s/^(\s*localparam int unsigned HostLineW\s*=\s*)[^;]+;.*$/\11;/" \
    rtl/common/svr_pkg.sv > "$dir/svr_pkg.sv"
  changed=$(diff rtl/common/svr_pkg.sv "$dir/svr_pkg.sv" | grep -c '^>' || true)
  [ "$changed" -eq 5 ] || fail "reduced package replaced $changed constants, expected 5"
}

# Bounded run at four read and two write trackers, outside the main run
if [ "${1:-}" = large ]; then
  rm -rf "$out/large"
  reduce_pkg "$out/large/pkg" 4 2 2 1
  sby -f -d "$out/large/bmc_large" formal/svr_hif_haz.sby bmc_large > "$out/large/bmc_large.log" 2>&1 || true
  result=$(awk '{print $1; exit}' "$out/large/bmc_large/status" 2>/dev/null || echo ERROR)
  grep -h 'summary: Elapsed clock time' "$out/large/bmc_large.log" || true
  [ "$result" = PASS ] || fail "bmc_large returned $result, see $out/large/bmc_large.log"
  echo "formal: bmc_large PASS at depth 14"
  exit 0
fi

rm -rf "$out/pkg" "$out/fault" "$out/sim"
reduce_pkg "$out/pkg" 2 1 2 1

# ============================================================================
# Planted faults, each on its own copy of the table
# ============================================================================
# raw:  a read no longer waits for the older write of its line
# pair: a write no longer sees the read of its line ordered in the same cycle
plant() {
  local name=$1 expr=$2
  mkdir -p "$out/fault/$name"
  sed -E -e "$expr" rtl/hif/svr_hif_haz.sv > "$out/fault/$name/svr_hif_haz.sv"
  if cmp -s rtl/hif/svr_hif_haz.sv "$out/fault/$name/svr_hif_haz.sv"; then
    fail "fault $name does not apply to rtl/hif/svr_hif_haz.sv"
  fi
}
plant raw 's/^(\s*assign rd_clear_o\s*=\s*rd_linked_q) & ~rd_pw_valid_q;/\1;/'
plant pair "s/^(\s*l_wr_pair_q\s*<=\s*).*;$/\11'b0;/"

# ============================================================================
# Proof tasks, in parallel
# ============================================================================
tasks=(prove cover fault_raw fault_pair tight_rar tight_release tight_retire)
declare -A pid
for task in "${tasks[@]}"; do
  sby -f -d "$out/$task" formal/svr_hif_haz.sby "$task" > "$out/$task.log" 2>&1 &
  pid[$task]=$!
done

# Verilator: the simulation form of every property at the proof size, with
# the bounds of svr_hif_haz_fv
sim_bounds=(-GRarBound=2 -GProgressBound=3 -GRetireBound=1)
sim_src=("$out/pkg/svr_pkg.sv" rtl/hif/svr_hif_ffs.sv rtl/hif/svr_hif_pick.sv
         rtl/hif/svr_hif_haz.sv formal/svr_hif_haz_prop.sv formal/tb_haz_sva.sv)
sim_ok=1
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -CFLAGS "-O1 -std=c++17" \
  --top-module tb_haz_sva "${sim_bounds[@]}" -Mdir "$out/sim" -o Vtb_haz_sva \
  "${sim_src[@]}" > "$out/sim_build.log" 2>&1 || sim_ok=0
if [ "$sim_ok" -eq 1 ]; then
  "$out/sim/Vtb_haz_sva" +verilator+rand+reset+2 +SEED=1 +CYCLES=40000 \
    > "$out/sim.log" 2>&1 || sim_ok=0
  grep -q "TEST PASSED: haz_sva" "$out/sim.log" || sim_ok=0
fi

# ============================================================================
# Results
# ============================================================================
# sby writes one status word per task. A proof passes only on PASS, and a
# planted fault or a tightened bound only on FAIL; UNKNOWN, TIMEOUT and
# ERROR fail the run.
status=0
printf '%-14s %-8s %-8s %8s\n' task expected result seconds
for task in "${tasks[@]}"; do
  wait "${pid[$task]}" || true
  seconds=$(sed -nE 's/.*summary: Elapsed clock time .*\(([0-9]+)\).*/\1/p' "$out/$task.log")
  result=$(awk '{print $1; exit}' "$out/$task/status" 2>/dev/null || echo ERROR)
  case $task in
    prove | cover) expected=PASS ;;
    *) expected=FAIL ;;
  esac
  printf '%-14s %-8s %-8s %8s\n' "$task" "$expected" "$result" "${seconds:--}"
  [ "$result" = "$expected" ] || status=1
done

# Each failure must come from the rule it is aimed at
declare -A rule=([fault_raw]=a_order [fault_pair]=a_order [tight_rar]=a_rar_no_wait
                 [tight_release]=a_release_bound [tight_retire]=a_retire_bound)
for task in "${!rule[@]}"; do
  grep -q "failed assertion .*\.${rule[$task]} " "$out/$task.log" || {
    echo "formal: $task did not fail on ${rule[$task]}" >&2
    status=1
  }
done

if [ "$sim_ok" -eq 1 ]; then
  echo "simulation     PASS"
  grep -h '^haz_sva:' "$out/sim.log"
else
  echo "simulation     FAIL     see $out/sim.log" >&2
  status=1
fi

[ "$status" -eq 0 ] || fail "see the logs in $out"
echo "formal: PASS"
