#!/usr/bin/env bash
# ============================================================================
# ci.sh : the stages of make ci and their times
# ============================================================================
set -u -o pipefail
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
logs=${CI_LOGS:-build/ci}
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.result "$logs"/*.time
TIMEFORMAT='%0R %0U %0S'

# ============================================================================
# Stage runner
# ============================================================================
# Each stage is a make target whose output goes to its own log, printed
# whole when the stage ends, so that stages running side by side do not mix.
# The processor time of a stage counts every process that it waited for,
# which gives an estimate of the stage on another number of cores.
stage() {
  local name=$1 code real user system
  { time make --no-print-directory "$name" > "$logs/$name.log" 2>&1; } 2> "$logs/$name.time"
  code=$?
  read -r real user system < "$logs/$name.time" || { real=0; user=0; system=0; }
  echo "$code $real $(( user + system ))" > "$logs/$name.result"
  return "$code"
}

minutes() {
  printf '%dm%02ds' $(( $1 / 60 )) $(( $1 % 60 ))
}

show() {
  local name=$1 code real cpu
  read -r code real cpu < "$logs/$name.result" || { code=1; real=0; cpu=0; }
  echo "==== $name ($(minutes "$real"), exit $code)"
  cat "$logs/$name.log"
}

ci_begin=$(date +%s)

# ============================================================================
# Stages
# ============================================================================
stage lint
show lint

# The coverage run gives the test verdicts, and the mutants read them.
# Elaboration, the proofs and the protocol models run beside it.
pids=()
stage coverage &
pids+=($!)
( stage elab; stage formal; stage model ) &
pids+=($!)
wait "${pids[@]}"
show coverage
show elab
show formal
show model

stage mutants
show mutants

# ============================================================================
# Summary
# ============================================================================
status=0
echo "==== stages"
printf '%-10s %-6s %9s %11s\n' stage result time cpu
for name in lint coverage elab formal model mutants; do
  read -r code real cpu < "$logs/$name.result" || { code=1; real=0; cpu=0; }
  [[ "$code" -eq 0 ]] && result=PASS || { result=FAIL; status=1; }
  printf '%-10s %-6s %9s %11s\n' "$name" "$result" "$(minutes "$real")" "$(minutes "$cpu")"
done
printf '%-10s %-6s %9s\n' all "" "$(minutes $(( $(date +%s) - ci_begin )))"

# The test verdicts of the coverage run close the output
if ! grep -E '^[0-9]+ passed, [0-9]+ failed$' "$logs/coverage.log" | tail -n 1; then
  echo "ci: the coverage stage gave no test verdict"
  status=1
fi
exit "$status"
