#!/usr/bin/env bash
# ============================================================================
# run_tier_formal.sh : resting sweep proof and its simulation form
# ============================================================================
# usage: formal/tier/run_tier_formal.sh [build folder], default build/formal/tier
# FORMAL_JOBS limits the proof tasks that run at once (default 3).
set -euo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
formal_name=tier
out=${1:-build/formal/tier}
source formal/formal_lib.sh

need_tools sby yosys yosys-abc yosys-smtbmc yices-smt2 verilator

# ============================================================================
# Reduced package and planted fault
# ============================================================================
# Two partitions, two regions, 2-bit pages and 3-bit frame and ring counts.
# Each constant named must be defined on exactly one line.
rm -rf "$out"
mkdir -p "$out/pkg"
names=(NumPart PartW NumRegion RegionW PageIdxW FrameCntW)
values=(2 1 2 1 2 3)
args=()
for i in "${!names[@]}"; do
  [ "$(grep -cE "^\s*localparam int unsigned ${names[$i]}\s*=" rtl/common/svr_pkg.sv)" -eq 1 ] \
    || fail "package constant ${names[$i]} not defined on exactly one line"
  args+=(-e "s/^(\s*localparam int unsigned ${names[$i]}\s*=\s*)[^;]+;.*$/\1${values[$i]};/")
done
sed -E "${args[@]}" rtl/common/svr_pkg.sv > "$out/pkg/svr_pkg.sv"

# keep: a failed look-up counts as a kept page again
plant_fault keep rtl/tier/svr_tier_sweep.sv \
  's/^(\s*assign kept_now\s*=\s*rsp_fire && )(mdc_eng_rsp_i\.status == EngKeep)( && part_q)/\1(\2 || mdc_eng_rsp_i.status == EngFetchErr)\3/'

# low: the set above frame_high takes priority over the clear at or below
# frame_low again, written as a clear that also needs frames at or below
# frame_high
plant_fault low rtl/tier/svr_tier_sweep.sv \
  "s/^(\s*if \()(alloc_used_frames_i\[p\] <= FrameCntW'\(csr_part_i\[p\]\.frame_)low(\))\) begin$/\1\2low\3 \&\& \2high\3) begin/"

# The sby file names the build folder of the default run
sby_file="$out/svr_tier_sweep.sby"
sed -e "s#build/formal/tier/#$out/#g" formal/tier/svr_tier_sweep.sby > "$sby_file"

# ============================================================================
# Proof tasks and simulation form
# ============================================================================
tasks=(bmc prove tight_rest tight_err fault_keep fault_low cover)
run_tasks "$sby_file" "${tasks[@]}"

# The concurrent form on the same sweep at the proof size, with random
# episodes that keep the assumptions
sim_check tb_sweep_rest_sva sweep_rest_sva \
  "$out/pkg/svr_pkg.sv" rtl/tier/svr_tier_pkg.sv rtl/tier/svr_tier_sweep.sv \
  rtl/tier/svr_tier_sweep_chk.sv formal/tier/svr_tier_sweep_prop.sv formal/tier/tb_sweep_rest_sva.sv

# ============================================================================
# Results
# ============================================================================
# The bounded task must pass as the proof and cover tasks do
task_results prove cover tight_rest tight_err fault_keep fault_low
wait "${task_pid[bmc]}" || true
bmc_seconds=$(sed -nE 's/.*summary: Elapsed clock time .*\(([0-9]+)\).*/\1/p' "$out/bmc.log")
bmc_result=$(awk '{print $1; exit}' "$out/bmc/status" 2>/dev/null || echo ERROR)
printf '%-13s %-8s %-8s %8s\n' bmc PASS "$bmc_result" "${bmc_seconds:--}"
[ "$bmc_result" = PASS ] || formal_status=1

expect_rule tight_rest a_rest_bound
expect_rule tight_err a_err_append
expect_rule fault_keep a_rest_bound
expect_rule fault_low a_low_idle
sim_report
formal_done
