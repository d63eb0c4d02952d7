#!/usr/bin/env bash
# Runs unit and top-level tests; prints one line per test and a summary.
# Usage: regress.sh [TEST] [SEED] [BUILD_DIR]
set -u
test_filter=${1:-}
seed=${2:-1}
build=${3:-build/test}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
mkdir -p "$build"

: "${SIM_RUN:?SIM_RUN is not set; run through make}"

passed=0
failed=0
known=0
failures=()

is_known() {
  grep -qE "^$1([[:space:]]|$)" dv/known_issues.list 2>/dev/null
}

run_one() {
  local name=$1 list=$2 top=$3 run_seed=$4
  shift 4
  local log="$build/$name.s$run_seed.log"
  timeout 900 $SIM_RUN -f "$list" $SIM_TOP_OPT "$top" $SIM_SEED_OPT "$run_seed" "$@" > "$log" 2>&1
  local rc=$?
  # A test passes only when the simulator exits 0 and the testbench printed its closing line with no failure
  if [ $rc -eq 0 ] && grep -qE '^[0-9]+ passed, 0 failed' "$log"; then
    if is_known "$name"; then
      echo "PASS  $name (seed $run_seed), listed as a known issue"
    else
      echo "PASS  $name (seed $run_seed)"
    fi
    passed=$((passed + 1))
  elif is_known "$name"; then
    echo "KNOWN $name (seed $run_seed) fails, see dv/known_issues.list ($log)"
    known=$((known + 1))
  else
    echo "FAIL  $name (seed $run_seed) rc=$rc ($log)"
    failed=$((failed + 1))
    failures+=("$name")
  fi
}

# Unit testbenches
while read -r unit unit_seed rest; do
  case "$unit" in ''|'#'*) continue ;; esac
  [ -n "$test_filter" ] && [ "$test_filter" != "$unit" ] && continue
  [ -n "$test_filter" ] && unit_seed=$seed
  # shellcheck disable=SC2086
  run_one "$unit" "dv/unit/$unit/files.f" "tb_$unit" "$unit_seed" $rest
done < dv/unit.list

# Top-level tests
while read -r name test_seed rest; do
  case "$name" in ''|'#'*) continue ;; esac
  [ -n "$test_filter" ] && [ "$test_filter" != "$name" ] && continue
  [ -n "$test_filter" ] && test_seed=$seed
  # shellcheck disable=SC2086
  run_one "$name" dv/tb/tb.f tb "$test_seed" "+TEST=$name" $rest
done < dv/tests/regress.list

total=$((passed + failed + known))
if [ $total -eq 0 ]; then
  echo "no test matched '${test_filter}'"
  exit 1
fi
echo "known issues failing: $known"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
