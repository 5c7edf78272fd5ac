#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run every registered test and summarize
# ============================================================================
# Tests of one unit share a simulation binary, so they run in a group named
# by the test's prefix; groups run side by side. A test
# listed in dv/known_failures.txt still runs and is reported, but its failure
# does not fail the run. Any other failure does.
set -u
cd "$(dirname "$0")/.."
mkdir -p build/logs
groups_max=${TEST_GROUPS:-4}
group_par=${TEST_GROUP_PAR:-$(( $(nproc) > 3 ? 3 : $(nproc) ))}

if [[ $# -eq 0 ]]; then
  echo "run_tests: no test registered" >&2
  exit 1
fi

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

run_one() {
  local t=$1 log="build/logs/$1.log" start
  start=$(date +%s)
  if make --no-print-directory "test-$t" > "$log" 2>&1 && grep -q "^TEST PASSED" "$log" \
     && ! grep -q "^TEST FAILED" "$log"; then
    echo PASS > "build/logs/$t.status"
  else
    echo FAIL > "build/logs/$t.status"
  fi
  echo "$(( $(date +%s) - start ))" > "build/logs/$t.time"
}

# Group by prefix, keeping the given order inside a group
declare -A group_tests
order=()
for t in "$@"; do
  g=${t%%_*}
  [[ -z "${group_tests[$g]+x}" ]] && order+=("$g")
  group_tests[$g]+="$t "
  rm -f "build/logs/$t.status"
done

# A group listed in TEST_PAR_GROUPS as group:target shares one binary, which
# the group builds with that make target first. Its tests then run side by
# side, a few at a time, or fail with the build log when the build fails.
# Any other group runs its tests one after another, and its first test builds.
# An entry without a target is refused, because tests that start side by
# side would each build the shared binary at once.
declare -A par_build
for spec in ${TEST_PAR_GROUPS:-}; do
  group=${spec%%:*}
  target=${spec#*:}
  if [[ "$spec" != *:* || -z "$group" || -z "$target" || "$target" == *:* ]]; then
    echo "run_tests: TEST_PAR_GROUPS entry '$spec' is not group:target" >&2
    exit 1
  fi
  par_build[$group]=$target
done

par_target() {
  [[ -n "${par_build[$1]+x}" ]] || return 1
  echo "${par_build[$1]}"
}

run_group() {
  local g=$1 t target
  if target=$(par_target "$g"); then
    # TEST_BUILD_JOBS gives the shared build more cores than the unit builds
    if ! make --no-print-directory ${TEST_BUILD_JOBS:+JOBS=$TEST_BUILD_JOBS} "$target" \
         > "build/logs/$g.build.log" 2>&1; then
      for t in ${group_tests[$g]}; do
        cp "build/logs/$g.build.log" "build/logs/$t.log"
        echo FAIL > "build/logs/$t.status"
        echo 0 > "build/logs/$t.time"
      done
      return
    fi
    for t in ${group_tests[$g]}; do
      while [[ $(jobs -rp | wc -l) -ge $group_par ]]; do sleep 1; done
      run_one "$t" &
    done
    wait
  else
    for t in ${group_tests[$g]}; do run_one "$t"; done
  fi
}

# Groups with a shared binary hold the longest runs, so they start first
first=()
rest=()
for g in "${order[@]}"; do
  if par_target "$g" > /dev/null; then first+=("$g"); else rest+=("$g"); fi
done

for g in "${first[@]}" "${rest[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $groups_max ]]; do sleep 1; done
  run_group "$g" &
done
wait

passed=0; failed=0; known_failed=0; failures=()
for t in "$@"; do
  status=$(cat "build/logs/$t.status" 2>/dev/null || echo FAIL)
  if [[ "$status" == PASS ]]; then
    shown=PASS; passed=$((passed + 1))
  elif is_known "$t"; then
    shown="FAIL (known issue)"; known_failed=$((known_failed + 1))
  else
    shown=FAIL; failed=$((failed + 1)); failures+=("$t")
  fi
  printf '%-32s %-20s %4ss\n' "$t" "$shown" "$(cat "build/logs/$t.time" 2>/dev/null || echo ?)"
  grep -h -E "^(THROUGHPUT|LATENCY|MEASURE)" "build/logs/$t.log" 2>/dev/null | sed 's/^/    /'
done

for t in "${failures[@]}"; do
  echo "---- $t (last lines of build/logs/$t.log)"
  tail -n 25 "build/logs/$t.log"
done
if [[ $known_failed -gt 0 ]]; then
  echo "known issues failing: $known_failed (listed in dv/known_failures.txt)"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
