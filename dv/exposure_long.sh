#!/usr/bin/env bash
# Exposure against the model at every drained point of many random messages,
# split over parallel seeds of random_orders.
# Usage: exposure_long.sh BUILD_DIR [MESSAGES] [SEEDS] [FIRST_SEED]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
out=$1
messages=${2:-2000000}
seeds=${3:-8}
first_seed=${4:-1}
drain_every=${DRAIN_EVERY:-10000}
mkdir -p "$out"

# Seeds share the messages; the first takes the remainder. A message takes
# about 28 cycles, so the watchdog's end is moved to 100 cycles a message; its
# no-progress check still ends a run that hangs.
list="$out/runs.list"
: > "$list"
for i in $(seq 0 $((seeds - 1))); do
  count=$((messages / seeds))
  [ "$i" -eq 0 ] && count=$((count + messages % seeds))
  echo "random_orders $((first_seed + i)) +MESSAGES=$count +DRAIN_EVERY=$drain_every" \
    "+CYCLE_LIMIT=$((count * 100 + 1000000))" >> "$list"
done

TEST_TIMEOUT=${TEST_TIMEOUT:-0} UNIT_LIST=/dev/null TEST_LIST="$list" bash dv/regress.sh "" 1 "$out/runs"
status=$?

# Each run compares at every drain_every messages and once more at its end
runs=$(grep -l "^PASS" "$out"/runs/*.result 2>/dev/null | wc -l)
points=$(cat "$out"/runs/*.log 2>/dev/null | grep -c '^drained point after')
echo "exposure-long: $messages messages over $seeds seeds, $runs runs passed," \
  "$((points + runs)) drained points compared ($points inside the runs, one at the end of each passing run)"
exit $status
