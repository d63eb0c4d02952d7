#!/usr/bin/env bash
# Line and branch coverage of rtl/ with Verilator, and the test plan's cover points.
# Usage: cov/run.sh [BUILD_DIR]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
out=${1:-build/cov}
mkdir -p "$out"
out=$(cd "$out" && pwd)
jobs=${JOBS:-$(nproc)}
run_timeout=${RUN_TIMEOUT:-1800}
top_params=${COV_TOP_PARAMS:-1}
opt=${COV_OPT:--O1}
verilator=${VERILATOR:-verilator}
known_list=dv/known_issues.list
fail_line='%(Error|Fatal)'
# The testbench's closing $fatal only restates the count of failed checks,
# and Verilator's $stop line follows every $fatal
fail_ignore='%Fatal: .*: [0-9]+ checks failed$|%Error: .*: Verilog \$stop$'
start=$(date +%s)

elapsed() {
  echo "$(($(date +%s) - start)) s"
}

for tool in "$verilator" verilator_coverage python3 make; do
  command -v "$tool" >/dev/null || { echo "coverage: missing tool $tool"; exit 1; }
done
bash dv/triage.sh --check "$known_list" || exit 1

mkdir -p "$out/dat" "$out/logs"
rm -f "$out"/dat/*.dat "$out"/logs/*.log "$out"/*.result "$out/builds.txt" "$out/runs.txt"

# Runs of the regression: one build for each testbench and parameter set
declare -A built
index=0
add_run() {
  local kind=$1 name=$2 seed=$3 list=$4 top=$5
  shift 5
  local params="" plusargs="" key word
  for word in "$@"; do
    case "$word" in
      -G*) params="$params $word" ;;
      *) plusargs="$plusargs $word" ;;
    esac
  done
  key=$(echo "$top$params" | tr -c 'A-Za-z0-9\n' '_')
  if [ -z "${built[$key]:-}" ]; then
    built[$key]=1
    echo "$key $list $top$params" >> "$out/builds.txt"
  fi
  index=$((index + 1))
  # shellcheck disable=SC2086
  echo $(printf '%03d' "$index") $kind $name $seed $key $plusargs >> "$out/runs.txt"
}
while read -r name seed rest; do
  case "$name" in ''|'#'*) continue ;; esac
  # shellcheck disable=SC2086
  add_run unit "$name" "$seed" "dv/unit/$name/files.f" "tb_$name" $rest
done < "${UNIT_LIST:-dv/unit.list}"
# COV_TOP_PARAMS=0 leaves out the top-level runs with parameters of their
# own, and with them two top-level builds
skipped=0
while read -r name seed rest; do
  case "$name" in ''|'#'*) continue ;; esac
  if [ "$top_params" != 1 ] && [[ " $rest" == *" -G"* ]]; then
    echo "coverage: not run, needs a top-level build of its own: $name $seed $rest"
    skipped=$((skipped + 1))
    continue
  fi
  # shellcheck disable=SC2086
  add_run top "$name" "$seed" dv/tb/tb.f tb "+TEST=$name" +EXIT_ZERO $rest
done < "${TEST_LIST:-dv/tests/regress.list}"
echo "coverage: $(wc -l < "$out/builds.txt") builds, $(wc -l < "$out/runs.txt") runs, $skipped top-level runs left out, $jobs jobs"

# Builds share one make, so that the C++ compiles of all of them share its
# jobs. Loops of more than 8 passes are not unrolled: with Verilator's limit
# of 64 the top level came to 1.4 GB of C++, and with 8 to 64 MB. With a limit
# of 1 Verilator loses non-blocking writes to vector elements made in a loop,
# which fails the host and pipeline unit tests (see tools/README.rst). The C++
# is compiled at -O1, which took a quarter of the time of Verilator's -Os on a
# large file.
{
  echo "all: $(awk '$3 == "tb" { printf "%s ", $1 }' "$out/builds.txt")"
  echo "all: $(awk '$3 != "tb" { printf "%s ", $1 }' "$out/builds.txt")"
  while read -r key list top params; do
    echo "$key:"
    # shellcheck disable=SC2016
    printf '\t@rm -rf %s\n' "$out/$key"
    printf '\t@%s --cc --exe --main --timing --assert --coverage-line --coverage-user --unroll-count 8 -Wno-fatal -Wno-lint -Wno-style --top-module %s -f %s %s --Mdir %s --prefix V%s -o V%s > %s 2>&1\n' \
      "$verilator" "$top" "$list" "$params" "$out/$key" "$key" "$key" "$out/logs/build.$key.log"
    printf '\t@$(MAKE) -C %s -f V%s.mk V%s OPT_FAST=%s OPT_GLOBAL=%s >> %s 2>&1\n' \
      "$out/$key" "$key" "$key" "$opt" "$opt" "$out/logs/build.$key.log"
    printf '\t@echo "coverage: built %s after %s s"\n' "$key" '$$(($$(date +%s) - '"$start"'))'
  done < "$out/builds.txt"
} > "$out/builds.mk"
make -k -j "$jobs" -f "$out/builds.mk" all
failed=0
while read -r key _rest; do
  if [ ! -x "$out/$key/V$key" ]; then
    echo "coverage: build $key failed ($out/logs/build.$key.log)"
    failed=$((failed + 1))
  fi
done < "$out/builds.txt"
echo "coverage: builds done after $(elapsed)"

# Each run: tag, kind, name, seed, build key, plusargs
run_one() {
  local tag=$1 kind=$2 name=$3 seed=$4 key=$5
  shift 5
  local log="$out/logs/$tag.$name.s$seed.log" rc verdict status reason started
  if [ ! -x "$out/$key/V$key" ]; then
    echo "FAIL $kind $name $log build $key failed" > "$out/$tag.result"
    return
  fi
  started=$(date +%s)
  timeout "$run_timeout" "$out/$key/V$key" "+verilator+seed+$seed" +verilator+error+limit+100000 \
    "+verilator+coverage+file+$out/dat/$tag.dat" "$@" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -qE '^[0-9]+ passed, 0 failed' "$log" && ! grep -qE "$fail_line" "$log"; then
    verdict="PASS"
  else
    verdict=$(bash dv/triage.sh "$known_list" "$name" "$log" "$rc" "$fail_line" "$fail_ignore")
  fi
  # A run's coverage counts only with its coverage file
  if [ ! -s "$out/dat/$tag.dat" ] && [ "${verdict%% *}" != FAIL ]; then
    verdict="FAIL no coverage file"
  fi
  status=${verdict%% *}
  reason=""
  [ "$status" = PASS ] || reason=", ${verdict#* }"
  echo "$status $kind $name $log seed $seed, $key${*:+, $*}, $(($(date +%s) - started)) s$reason" > "$out/$tag.result"
}
export -f run_one
export out run_timeout known_list fail_line fail_ignore

# shellcheck disable=SC2016
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$out/runs.txt"
: > "$out/results.txt"
known=0
while read -r tag kind _rest; do
  cat "$out/$tag.result"
  case "$(cut -d' ' -f1 "$out/$tag.result")" in
    PASS) ;;
    KNOWN) known=$((known + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
  [ "$kind" = top ] && cut -d' ' -f1,3,4 "$out/$tag.result" >> "$out/results.txt"
done < "$out/runs.txt"
echo "coverage: runs done after $(elapsed), $known known issues"

# Merge, keep the RTL less the exclusions, and let verilator_coverage count
status=0
dats=("$out"/dat/*.dat)
if [ ! -e "${dats[0]}" ]; then
  echo "coverage: no coverage file was written"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${dats[@]}" > "$out/logs/merge.log" 2>&1 || {
  cat "$out/logs/merge.log"
  exit 1
}
rm -f "$out"/unit.*.dat
python3 cov/filter.py "$out/merged.dat" --exclusions cov/exclusions.txt --out "$out" || status=1

# The tool's own summary: line and branch points, and cover statements
summary() {
  verilator_coverage --annotate "$2" --annotate-min 1 "$1" 2>&1 |
    awk '$1 ~ /^(line|branch|user)$/ && $2 == ":" { sub(/^ +/, ""); print }'
}
printf '%-16s %s\n' unit "points covered, from verilator_coverage"
for dat in "$out"/unit.*.dat; do
  [ -e "$dat" ] || continue
  unit=$(basename "$dat" .dat)
  unit=${unit#unit.}
  summary "$dat" "$out/annotated.units/$unit" | tr -s ' ' | paste -sd' ' | sed "s/^/$(printf '%-16s ' "$unit")/"
done
rm -rf "$out/annotated"
summary "$out/rtl.dat" "$out/annotated" > "$out/summary.txt"
sed 's/^/overall          /' "$out/summary.txt"
for kind in line branch; do
  figure=$(awk -v kind="$kind" '$1 == kind { sub(/%/, "", $3); print $3 }' "$out/summary.txt")
  if [ -z "$figure" ]; then
    echo "coverage: no $kind figure in the summary of verilator_coverage"
    status=1
  elif awk -v figure="$figure" 'BEGIN { exit !(figure < 90.0) }'; then
    echo "coverage: $kind coverage $figure% is below 90%"
    status=1
  fi
done

# A missed point fails the run unless dv/known_issues.list names it under
# "coverage", with an ERE for its MISS line
python3 cov/cover_points.py --plan cov/cover_points.txt --results "$out/results.txt" \
  > "$out/cover_points.txt"
points_rc=$?
grep -E '^cover points' "$out/cover_points.txt"
[ $points_rc -le 1 ] || status=1
listed_misses="$out/listed_misses.txt"
bash dv/triage.sh --entries "$known_list" coverage > "$listed_misses"
while read -r miss; do
  if [ -s "$listed_misses" ] && echo "$miss" | grep -qE -f "$listed_misses"; then
    echo "KNOWN $miss, a listed known issue"
  else
    echo "$miss"
    status=1
  fi
done < <(grep '^MISS' "$out/cover_points.txt")
while read -r ere; do
  grep '^MISS' "$out/cover_points.txt" | grep -qE -- "$ere" ||
    echo "known issues: 'coverage | $ere' matched no missed cover point, so it can leave $known_list"
done < "$listed_misses"

echo "coverage: uncovered points are the lines marked %00 in $out/annotated, exclusions in $out/excluded.txt"
if [ $failed -gt 0 ]; then
  echo "coverage: $failed builds or runs failed"
  status=1
fi
echo "coverage: wall time $(elapsed)"
exit $status
