#!/usr/bin/env bash
# Applies each mutant of the enabled units to a copy of the tree and runs its
# test. A mutant is killed when the testbench runs and reports a failure; a
# build error or a time-out is not a kill.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
: "${SIM_RUN:?SIM_RUN is not set; run through make}"
work=${1:-build/mutants}
mkdir -p "$work"
killed=0
survived=0
unbuilt=0
while IFS=$'\t' read -r id unit file line kind old new test; do
  case "$id" in ''|'#'*) continue ;; esac
  grep -qxF "$unit" dv/mutants/enabled.list || continue
  copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy"/
  current=$(sed -n "${line}p" "$copy/$file")
  if [[ "$current" != *"$old"* ]]; then
    # A line that moved is followed when its text stands exactly once in the file
    moved=$(grep -nF -- "$old" "$copy/$file" | cut -d: -f1)
    if [ -n "$moved" ] && [ "$(echo "$moved" | wc -l)" -eq 1 ]; then
      line=$moved
    else
      echo "GONE     $id $file:$line no longer holds the old text"
      unbuilt=$((unbuilt + 1))
      continue
    fi
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  log="$copy/run.log"
  (cd "$copy" && timeout 900 $SIM_RUN -f "dv/unit/$test/files.f" $SIM_TOP_OPT "tb_$test" $SIM_SEED_OPT 1) > "$log" 2>&1
  rc=$?
  # A kill needs the testbench to have run: a failed check, the watchdog, or
  # an assertion or $error reported with its simulation time
  if [ $rc -ne 0 ] && [ $rc -ne 124 ] &&
     grep -qE '^[0-9]+ passed, [1-9][0-9]* failed|watchdog|^[[:space:]]+Time: [0-9]+' "$log"; then
    echo "KILLED   $id ($unit, $test)"
    killed=$((killed + 1))
  elif [ $rc -eq 0 ] && grep -qE '^[0-9]+ passed, 0 failed' "$log"; then
    if grep -qE "^$id[[:space:]]" dv/mutants/waived.list; then
      echo "WAIVED   $id ($unit, $file:$line): $(grep -E "^$id[[:space:]]" dv/mutants/waived.list | cut -f2-)"
    else
      echo "SURVIVED $id ($unit, $file:$line)"
      survived=$((survived + 1))
    fi
  else
    echo "UNBUILT  $id ($unit): no test result, see $log"
    unbuilt=$((unbuilt + 1))
  fi
done < dv/mutants/mutants.tsv
echo "mutants: $killed killed, $survived survived, $unbuilt not run"
[ "$survived" -eq 0 ] && [ "$unbuilt" -eq 0 ]
