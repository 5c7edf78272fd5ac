#!/usr/bin/env bash
# ============================================================================
# coverage.sh : coverage builds, test runs and the coverage report
# ============================================================================
set -u -o pipefail
cd "$(dirname "$0")/.."
root=$(pwd)

# Verilator for the coverage builds, called by make through VERILATOR
if [[ "${1:-}" == verilator ]]; then
  shift
  # Split the function that registers the coverage points. Unsplit, it holds
  # every point of the top-level build, and gcc spent over 50 minutes on it.
  exec bash scripts/verilator.sh --coverage-line --coverage-user --output-split-cfuncs 2000 \
    -CFLAGS -DVL_USER_FATAL "$root/dv/coverage/svr_cov_fatal.cpp" "$@"
fi

if [[ $# -eq 0 ]]; then
  echo "COVERAGE FAILED: no test given" >&2
  exit 1
fi
for tool in verilator verilator_coverage python3 make; do
  command -v "$tool" > /dev/null || { echo "COVERAGE FAILED: $tool not found" >&2; exit 1; }
done

jobs=${JOBS:-3}
out=${COV_BUILD:-build/coverage}
data=$root/$out/data
rm -rf "$data" "$out/report" "$out/logs"
mkdir -p "$data" "$out/report" "$out/logs" build/logs

# Every make below, including those of run_tests.sh, builds into $out with
# this script as Verilator and gives each test its own data file.
base_flags="${MAKEFLAGS:-} BUILD=$out VERILATOR=bash\\ scripts/coverage.sh\\ verilator"
base_flags+=" VL_RUN_ARGS=${COV_RUN_ARGS// /\\ }\\ +verilator+coverage+file+$data/\$\$@.dat"

# Tests that run no Verilated model, so they run for their verdict and
# write no data
no_model=" refmodel "

model_tests=()
for t in "$@"; do
  [[ "$no_model" == *" $t "* ]] || model_tests+=("$t")
done

failed=0

# One run of every test gives the verdicts of the test stage and the data.
# The top-level testbench builds with every core while the unit groups build
# on one core each, and its tests then run $jobs - 1 at a time.
export MAKEFLAGS="$base_flags JOBS=1"
groups=$(( jobs / 2 + 1 ))
TEST_PAR_GROUPS=tb:tb-build TEST_BUILD_JOBS=$jobs TEST_GROUPS=$(( groups > 2 ? groups : 2 )) \
  TEST_GROUP_PAR=$(( jobs > 2 ? jobs - 1 : 1 )) \
  bash scripts/run_tests.sh "$@" > "$out/tests.txt"
tests_status=$?
cat "$out/tests.txt"

for t in "${model_tests[@]}"; do
  cp -f "build/logs/$t.log" "$out/logs/" 2> /dev/null
done

# Merge, annotate and report
shopt -s nullglob
files=("$data"/*.dat)
if [[ ${#files[@]} -eq 0 ]]; then
  echo "COVERAGE FAILED: no coverage data"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${files[@]}" > "$out/merge.log" 2>&1 \
  || { cat "$out/merge.log"; echo "COVERAGE FAILED: merge"; exit 1; }
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" >> "$out/merge.log" 2>&1 \
  || { echo "COVERAGE FAILED: lcov output"; failed=1; }
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" \
  >> "$out/merge.log" 2>&1 || { echo "COVERAGE FAILED: annotation"; failed=1; }

python3 scripts/coverage.py "$out/merged.dat" "$data" dv/coverage/exclusions.txt \
  dv/coverage/holes.txt "$out/report" "${model_tests[@]}" > "$out/report/summary.txt"
[[ $? -eq 0 ]] || failed=1
cat "$out/report/summary.txt"

# The test verdicts close the output, for CI
if [[ $failed -ne 0 ]]; then
  echo "coverage: failed (report in $out/report)"
fi
tail -n 1 "$out/tests.txt"
[[ $failed -eq 0 && $tests_status -eq 0 ]]
