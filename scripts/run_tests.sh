#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run every registered test and summarize
# ============================================================================
# A test listed in dv/known_failures.txt still runs and is reported, but its
# failure does not fail the run. Any other failure does.
set -u
cd "$(dirname "$0")/.."
mkdir -p build/logs

known=()
if [[ -f dv/known_failures.txt ]]; then
  while read -r name _; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    known+=("$name")
  done < dv/known_failures.txt
fi

is_known() {
  local t
  for t in "${known[@]}"; do [[ "$t" == "$1" ]] && return 0; done
  return 1
}

if [[ $# -eq 0 ]]; then
  echo "run_tests: no test registered" >&2
  exit 1
fi

passed=0; failed=0; known_failed=0; failures=()
for t in "$@"; do
  log="build/logs/$t.log"
  start=$(date +%s)
  if make --no-print-directory "test-$t" > "$log" 2>&1 && grep -q "^TEST PASSED" "$log" \
     && ! grep -q "^TEST FAILED" "$log"; then
    status=PASS; passed=$((passed + 1))
  elif is_known "$t"; then
    status="FAIL (known issue)"; known_failed=$((known_failed + 1))
  else
    status=FAIL; failed=$((failed + 1)); failures+=("$t")
  fi
  printf '%-32s %-20s %4ss\n' "$t" "$status" "$(( $(date +%s) - start ))"
  grep -h -E "^(THROUGHPUT|LATENCY|MEASURE)" "$log" | sed 's/^/    /'
done

for t in "${failures[@]}"; do
  echo "---- $t (last lines of build/logs/$t.log)"
  tail -n 25 "build/logs/$t.log"
done
[[ $known_failed -gt 0 ]] && echo "known issues failing: $known_failed (see dv/known_failures.txt)"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
