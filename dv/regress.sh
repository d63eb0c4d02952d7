#!/usr/bin/env bash
# Runs unit and top-level tests in parallel; prints one line per test and a summary.
# Usage: regress.sh [TEST] [SEED] [BUILD_DIR] [EXTRA_ARGS]
# UNIT_LIST and TEST_LIST name other lists of unit and top-level runs.
set -u
test_filter=${1:-}
seed=${2:-1}
build=${3:-build/test}
extra=${4:-}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
mkdir -p "$build"
rm -f "$build"/*.result

: "${SIM_RUN:?SIM_RUN is not set; run through make}"
: "${SIM_FAIL_LINE:?SIM_FAIL_LINE is not set; run through make}"
: "${SIM_RANDOM_STATE_OPT:?SIM_RANDOM_STATE_OPT is not set; run through make}"
known_list=dv/known_issues.list
bash dv/triage.sh --check "$known_list" || exit 1
jobs=${JOBS:-$(nproc)}
UNIT_LIST=${UNIT_LIST:-}
TEST_LIST=${TEST_LIST:-}

# One job: name, file list, top, seed, extra arguments
run_one() {
  local index=$1 name=$2 list=$3 top=$4 run_seed=$5
  shift 5
  local tag log rc status start_state=
  tag=$(printf '%03d' "$index")
  log="$build/$tag.$name.s$run_seed.log"
  # The top's registers start from a random state drawn from the run's seed
  [ "$top" = tb ] && start_state=${SIM_RANDOM_STATE_OPT//@SEED@/$run_seed}
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-1200}" $SIM_RUN -f "$list" $SIM_TOP_OPT "$top" $SIM_SEED_OPT "$run_seed" \
    $start_state "$@" > "$log" 2>&1
  rc=$?
  # A pass needs exit 0, the testbench's closing line with no failure and no
  # failure line of the simulator
  if [ $rc -eq 0 ] && grep -qE '^[0-9]+ passed, 0 failed' "$log" && ! grep -qE -- "$SIM_FAIL_LINE" "$log"; then
    status=PASS
  else
    status=FAIL
  fi
  echo "$status $name $run_seed $rc $log $*" > "$build/$tag.result"
}
export -f run_one
export build SIM_RUN SIM_TOP_OPT SIM_SEED_OPT SIM_FAIL_LINE SIM_RANDOM_STATE_OPT TEST_TIMEOUT

# Job list; a job that a seed override makes identical to an earlier one runs once
index=0
joblist="$build/jobs.txt"
: > "$joblist"
declare -A queued
add_job() {
  local job
  job=$(echo "$1" | tr -s ' ' | sed 's/ $//')
  [ -n "${queued[$job]:-}" ] && return
  queued[$job]=1
  index=$((index + 1))
  echo "$index $job" >> "$joblist"
}
while read -r unit unit_seed rest; do
  case "$unit" in ''|'#'*) continue ;; esac
  [ -n "$test_filter" ] && [ "$test_filter" != "$unit" ] && continue
  [ -n "$test_filter" ] && unit_seed=$seed
  add_job "$unit dv/unit/$unit/files.f tb_$unit $unit_seed $rest"
done < "${UNIT_LIST:-dv/unit.list}"
while read -r name test_seed rest; do
  case "$name" in ''|'#'*) continue ;; esac
  [ -n "$test_filter" ] && [ "$test_filter" != "$name" ] && continue
  [ -n "$test_filter" ] && test_seed=$seed
  add_job "$name dv/tb/tb.f tb $test_seed +TEST=$name $rest $extra"
done < "${TEST_LIST:-dv/tests/regress.list}"

if [ "$index" -eq 0 ]; then
  echo "no test matched '${test_filter}'"
  exit 1
fi

# shellcheck disable=SC2016
xargs -d '\n' -n 1 -P "$jobs" bash -c 'run_one $1' _ < "$joblist"

passed=0
failed=0
known=0
declare -A ran_name passed_name known_name
rm -f "$build"/*.failures
for result in "$build"/*.result; do
  read -r status name run_seed rc log extra < "$result"
  ran_name[$name]=1
  listed=no
  [ -n "$(bash dv/triage.sh --entries "$known_list" "$name")" ] && listed=yes
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    [ $listed = yes ] && passed_name[$name]=1
    echo "PASS  $name (seed $run_seed${extra:+, $extra})"
    continue
  fi
  verdict=$(bash dv/triage.sh "$known_list" "$name" "$log" "$rc" "$SIM_FAIL_LINE")
  if [ "${verdict%% *}" = KNOWN ]; then
    known=$((known + 1))
    [ "${known_name[$name]:-}" = 0 ] || known_name[$name]=1
    grep -E -- "$SIM_FAIL_LINE" "$log" >> "$build/$name.failures"
    echo "KNOWN $name (seed $run_seed${extra:+, $extra}) fails as listed, ${verdict#KNOWN } ($log)"
  else
    failed=$((failed + 1))
    known_name[$name]=0
    [ $listed = yes ] && note=", although listed" || note=""
    echo "FAIL  $name (seed $run_seed${extra:+, $extra}) rc=$rc$note, ${verdict#FAIL } ($log)"
  fi
done

# Entries that can leave the list
for name in "${!passed_name[@]}"; do
  [ -z "${known_name[$name]:-}" ] &&
    echo "known issues: every run of $name passed, so its entries can leave $known_list"
done
for name in "${!known_name[@]}"; do
  [ "${known_name[$name]}" = 1 ] || continue
  while read -r ere; do
    grep -qE -- "$ere" "$build/$name.failures" ||
      echo "known issues: '$name | $ere' matched no failure line, so it can leave $known_list"
  done < <(bash dv/triage.sh --entries "$known_list" "$name")
done
if [ -z "$test_filter$UNIT_LIST$TEST_LIST" ]; then
  while read -r name; do
    [ -n "${ran_name[$name]:-}" ] || [ "$name" = coverage ] ||
      echo "known issues: $name is listed but no run has that name"
  done < <(bash dv/triage.sh --names "$known_list")
fi
echo "known issues failing: $known"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
