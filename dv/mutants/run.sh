#!/usr/bin/env bash
# Applies each mutant of the enabled units to a copy of the tree and runs its
# test, several at a time. A mutant is killed when the testbench runs and
# reports a failure; a build error or a time-out is not a kill.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
: "${SIM_RUN:?SIM_RUN is not set; run through make}"
: "${SIM_FAIL_LINE:?SIM_FAIL_LINE is not set; run through make}"
work=${1:-build/mutants}
jobs=${JOBS:-$(nproc)}
mkdir -p "$work"
work=$(cd "$work" && pwd)
rm -f "$work"/*.result

# One mutant: id, unit, file, line, old text, new text, test
run_mutant() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local copy="$work/$id" current moved where log rc
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv formal "$copy"/
  [ -f "$copy/$file" ] || {
    echo "GONE     $id ($unit): $file no longer exists" > "$work/$id.result"
    return
  }
  current=$(sed -n "${line}p" "$copy/$file")
  moved=""
  if [[ "$current" != *"$old"* ]]; then
    # A line that moved is followed when its old text stands exactly once in the file
    where=$(grep -nF -- "$old" "$copy/$file" | cut -d: -f1 | tr '\n' ' ' | sed 's/ $//')
    if [ -z "$where" ]; then
      echo "GONE     $id ($unit): $file:$line no longer holds the old text, and no other line does" > "$work/$id.result"
      return
    elif [[ "$where" == *" "* ]]; then
      echo "GONE     $id ($unit): $file:$line no longer holds the old text, which now stands on lines $where" > "$work/$id.result"
      return
    fi
    moved=", moved from line $line to $where"
    line=$where
  fi
  python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
PY
  log="$copy/run.log"
  # A mutant can fail a check every cycle, so the log keeps its first 20 MB
  # and the run goes on to its end
  (cd "$copy" && timeout 900 $SIM_RUN -f "dv/unit/$test/files.f" $SIM_TOP_OPT "tb_$test" $SIM_SEED_OPT 1) 2>&1 |
    { head -c 20000000; cat > /dev/null; } > "$log"
  rc=${PIPESTATUS[0]}
  # A kill needs the testbench to have run: a failed check, the watchdog, or
  # a failure line of the simulator ($error, $fatal or an assertion)
  if [ $rc -ne 0 ] && [ $rc -ne 124 ] &&
     grep -qE -e '^[0-9]+ passed, [1-9][0-9]* failed|watchdog' -e "$SIM_FAIL_LINE" "$log"; then
    echo "KILLED   $id ($unit, $test$moved)" > "$work/$id.result"
  elif [ $rc -eq 0 ] && grep -qE '^[0-9]+ passed, 0 failed' "$log"; then
    if grep -qE "^$id[[:space:]]" dv/mutants/waived.list; then
      echo "WAIVED   $id ($unit, $file:$line$moved): $(grep -E "^$id[[:space:]]" dv/mutants/waived.list | cut -f2-)" > "$work/$id.result"
    else
      echo "SURVIVED $id ($unit, $file:$line$moved)" > "$work/$id.result"
    fi
  else
    echo "UNBUILT  $id ($unit$moved): no test result, see $log" > "$work/$id.result"
  fi
}
export -f run_mutant
export work SIM_RUN SIM_TOP_OPT SIM_SEED_OPT SIM_FAIL_LINE

# Rows of the enabled units, tab separated, one job each
grep -v '^#' dv/mutants/mutants.tsv | while IFS=$'\t' read -r id unit file line kind old new test; do
  [ -n "$id" ] || continue
  grep -qxF "$unit" dv/mutants/enabled.list || continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" "$new" "$test"
done | xargs -0 -n 7 -P "$jobs" bash -c 'run_mutant "$@"' _

killed=0
survived=0
waived=0
gone=0
unbuilt=0
for result in "$work"/*.result; do
  [ -e "$result" ] || continue
  cat "$result"
  case "$(cut -c1-8 "$result")" in
    KILLED*) killed=$((killed + 1)) ;;
    SURVIVED) survived=$((survived + 1)) ;;
    WAIVED*) waived=$((waived + 1)) ;;
    GONE*) gone=$((gone + 1)) ;;
    *) unbuilt=$((unbuilt + 1)) ;;
  esac
done
# A gone mutant fails the run until its row is reconciled with the RTL
echo "mutants: $killed killed, $survived survived, $waived waived, $gone whose line is gone, $unbuilt not run"
[ "$killed" -gt 0 ] && [ "$survived" -eq 0 ] && [ "$gone" -eq 0 ] && [ "$unbuilt" -eq 0 ]
