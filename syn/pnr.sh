#!/usr/bin/env bash
# ============================================================================
# pnr.sh : place and route each unit and check the results
# ============================================================================
# usage: syn/pnr.sh [unit...]
# PNR_JOBS units run at a time on PNR_CORES threads each, PNR_CHECK_ONLY=1
# repeats the checks alone, BUILD_DIR moves the work area (default build)
set -uo pipefail
repo=$(cd "$(dirname "$0")/.." && pwd)
work=${BUILD_DIR:-$repo/build}/pnr
units=("$@")
[[ ${#units[@]} -gt 0 ]] || units=(lcmp ldec mdc csr hif msch alloc qos tier rpk)
parallel=${PNR_JOBS:-2}
cores=${PNR_CORES:-$(( $(nproc) / parallel ))}
(( cores > 0 )) || cores=1
mkdir -p "$work"

# Flow run of one unit, up to the final report
run_unit() {
  local unit=$1 top=svr_$1
  local base=$work/$top/logs/asap7/$top/base
  # The copy engine instances the compressor and the stored-form writer
  local lists=("$unit")
  [[ "$unit" == tier || "$unit" == rpk ]] && lists=(lcmp ldec move "$unit")
  {
    echo "-f rtl/svr_common.f"
    printf -- '-f rtl/svr_%s.f\n' "${lists[@]}"
  } > "$work/$top.f"
  # svr_tier needs room beside its RAM macros for the hold buffers
  local util=${CORE_UTILIZATION:-40}
  [[ "$unit" == tier && -z "${CORE_UTILIZATION:-}" ]] && util=30
  local start=$SECONDS
  rm -f "$work/$top.status"
  SVR_LAYOUT=1 FLOW_WORK=$work NUM_CORES=$cores CORE_UTILIZATION=$util \
    "$repo/syn/flow.sh" "$top" "$work/$top.f" "$base/6_report.log" > "$work/$top.log" 2>&1
  echo "$? $(( SECONDS - start ))" > "$work/$top.status"
}

if [[ -z "${PNR_CHECK_ONLY:-}" ]]; then
  for unit in "${units[@]}"; do
    while (( $(jobs -rp | wc -l) >= parallel )); do wait -n; done
    echo "pnr: start svr_$unit"
    run_unit "$unit" &
  done
  wait
fi

# Checks from the flow reports
fail=0
result() {
  printf '%-10s %-12s %-5s %s\n' "$1" "$2" "$3" "$4"
  [[ $3 == PASS ]] || fail=1
}
for unit in "${units[@]}"; do
  top=svr_$unit
  logs=$work/$top/logs/asap7/$top/base
  reports=$work/$top/reports/asap7/$top/base
  status=missing seconds=0
  [[ -f $work/$top.status ]] && read -r status seconds < "$work/$top.status"
  detail="exit $status, $(( seconds / 60 )) min"
  if [[ $status == 0 && -f $logs/6_report.log ]]; then
    result "$top" flow PASS "$detail"
  else
    [[ -f $logs/6_report.log ]] || detail="$detail, no final report"
    result "$top" flow FAIL "$detail"
  fi

  # Size of the routed unit, for the record
  size=$(awk '$1 == "cells" || $1 == "macros" || $1 == "area" { printf "%s %s, ", $2, $1 }' \
    "$reports/6_corners.rpt" 2>/dev/null)
  printf '%-10s %-12s %-5s %s\n' "$top" size INFO "${size%, }"
  buffers=$(cat "$logs"/4_1_cts.log "$logs"/5_1_grt.log 2>/dev/null |
    awk '/Inserted [0-9]+ hold buffers/ { n += $(NF - 2) } END { print n + 0 }')
  printf '%-10s %-12s %-5s %s\n' "$top" hold-buffers INFO "$buffers"

  # Routing: every net routed in the final database
  routed=$(sed -n 's/^routed \([01]\)$/\1/p' "$reports/6_corners.rpt" 2>/dev/null)
  if [[ $routed == 1 ]] && grep -q "5_2_route.odb" "$logs/5_2_route.log" 2>/dev/null; then
    result "$top" routed PASS "every net routed"
  elif [[ -z $routed ]]; then
    result "$top" routed FAIL "no routing state"
  else
    result "$top" routed FAIL "unrouted nets"
  fi

  # Router DRC: count after the last iteration, and an empty DRC report
  drc=$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$logs/5_2_route.log" 2>/dev/null | tail -1)
  if [[ -z $drc || ! -f $reports/5_route_drc.rpt ]]; then
    result "$top" drc FAIL "no DRC count"
  elif [[ $drc == 0 && ! -s $reports/5_route_drc.rpt ]]; then
    result "$top" drc PASS "0 violations"
  else
    result "$top" drc FAIL "$drc violations"
  fi

  # Worst setup and hold slack per corner
  for corner in WC BC; do
    for check in setup hold; do
      [[ $check == setup ]] && delay=max || delay=min
      slack=$(awk -v c="corner $corner $delay" '
        /^corner / { on = ($0 == c); next }
        on && NF == 2 && $2 ~ /^-?[0-9.]+$/ { if (w == "" || $2 + 0 < w + 0) w = $2 }
        END { print w }' "$reports/6_corners.rpt" 2>/dev/null)
      if [[ -z $slack ]]; then
        result "$top" "$check-$corner" FAIL "no slack found"
      elif awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
        result "$top" "$check-$corner" FAIL "$slack ps"
      else
        result "$top" "$check-$corner" PASS "$slack ps"
      fi
    done
  done

  # Reset release: recovery and removal at every asynchronous reset pin
  pins=$(sed -n 's/^reset pins \([0-9]*\)$/\1/p' "$reports/6_corners.rpt" 2>/dev/null)
  for corner in WC BC; do
    for check in recovery removal; do
      [[ $check == recovery ]] && delay=max || delay=min
      slack=$(sed -n "s/^reset $corner $delay \(-\?[0-9.]*\)$/\1/p" "$reports/6_corners.rpt" 2>/dev/null)
      if [[ -z $pins || $pins == 0 || -z $slack ]]; then
        result "$top" "$check-$corner" FAIL "no reset paths found"
      elif awk -v s="$slack" 'BEGIN { exit !(s < 0) }'; then
        result "$top" "$check-$corner" FAIL "$slack ps, $pins pins"
      else
        result "$top" "$check-$corner" PASS "$slack ps, $pins pins"
      fi
    done
  done
done
exit $fail
