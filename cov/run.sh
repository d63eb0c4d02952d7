#!/usr/bin/env bash
# Line and branch coverage of rtl/ with Verilator, and the test plan's cover points.
# Usage: cov/run.sh [BUILD_DIR] (from anywhere; paths are taken from the repository root)
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 2
out=${1:-build/cov}
jobs=${JOBS:-$(nproc)}
build_jobs=${BUILD_JOBS:-4}
top_compile_jobs=${TOP_COMPILE_JOBS:-6}
run_timeout=${RUN_TIMEOUT:-1500}
runs_list=${RUNS_LIST:-cov/runs.list}
verilator=${VERILATOR:-verilator}
start=$(date +%s)

mkdir -p "$out/dat" "$out/logs"
touch "$out/started"
rm -f "$out"/dat/*.dat "$out"/logs/*.log "$out"/*.result "$out/builds.txt" "$out/runs.txt"

# Build and run lists
# A build is the testbench top plus its -G options; + options go to the run
index=0
declare -A build_of
while read -r kind name seed rest; do
  case "$kind" in ''|'#'*) continue ;; esac
  params=""
  plusargs=""
  for word in $rest; do
    case "$word" in
      -G*) params="$params $word" ;;
      *) plusargs="$plusargs $word" ;;
    esac
  done
  case "$kind" in
    top) list=dv/tb/tb.f; top=tb; plusargs="+TEST=$name$plusargs" ;;
    unit) list=dv/unit/$name/files.f; top=tb_$name ;;
    *) echo "coverage: unknown kind '$kind' in $runs_list"; exit 1 ;;
  esac
  key="$top$(echo "$params" | tr ' =' '_-')"
  if [ -z "${build_of[$key]:-}" ]; then
    build_of[$key]=$key
    echo "$key $list $top$params" >> "$out/builds.txt"
  fi
  index=$((index + 1))
  # Unquoted so that no blank is left at the end, which xargs -L reads as a continuation
  # shellcheck disable=SC2086
  echo $(printf '%03d' "$index") $kind $name $seed $key $plusargs >> "$out/runs.txt"
done < "$runs_list"

# Each build: key, file list, top, -G options
build_one() {
  local key=$1 list=$2 top=$3
  shift 3
  local log="$out/logs/build.$key.log" compile_jobs=2
  # A build is reused only when no source or testbench file is newer
  if [ -n "${REUSE:-}" ] && [ -x "$out/$key/V$key" ] &&
     [ -z "$(find rtl dv -newer "$out/$key/V$key" -type f -print -quit)" ]; then
    echo "PASS build $key, reused" > "$out/$key.result"
    return
  fi
  [ "$top" = tb ] && compile_jobs=$top_compile_jobs
  if "$verilator" --binary --timing --assert --coverage-line --coverage-user \
      -Wno-fatal -Wno-lint -Wno-style --build-jobs "$compile_jobs" \
      --top-module "$top" -f "$list" "$@" --Mdir "$out/$key" -o "V$key" > "$log" 2>&1; then
    echo "PASS build $key" > "$out/$key.result"
  # The C++ compile is run once more after a broken precompiled header, which
  # is what a compile killed for lack of memory leaves behind
  elif [ -f "$out/$key/V$key.mk" ] && grep -q 'PCH files were found, but they were invalid' "$log" &&
       make -C "$out/$key" -f "V$key.mk" -j 2 "V$key" >> "$log" 2>&1; then
    echo "PASS build $key, compiled at the second attempt" > "$out/$key.result"
  else
    echo "FAIL build $key ($log)" > "$out/$key.result"
  fi
}

# Each run: tag, kind, name, seed, build key, plusargs
run_one() {
  local tag=$1 kind=$2 name=$3 seed=$4 key=$5
  shift 5
  local log="$out/logs/$tag.$name.s$seed.log" rc status
  if [ ! -x "$out/$key/V$key" ]; then
    echo "FAIL $name $log seed $seed, build $key failed" > "$out/$tag.result"
    return
  fi
  timeout "$run_timeout" "$out/$key/V$key" "+verilator+seed+$seed" +verilator+error+limit+100000 \
    "+verilator+coverage+file+$out/dat/$tag.dat" "$@" > "$log" 2>&1
  rc=$?
  # A pass needs exit 0, the closing line with no failure, no error from an assertion
  # and a coverage file
  if [ $rc -eq 0 ] && grep -qE '^[0-9]+ passed, 0 failed' "$log" &&
     ! grep -qE '%(Error|Fatal)' "$log" && [ -s "$out/dat/$tag.dat" ]; then
    status=PASS
  else
    status=FAIL
  fi
  echo "$status $name $log seed $seed, rc $rc${*:+, $*}" > "$out/$tag.result"
}
export -f build_one run_one
export out verilator run_timeout top_compile_jobs

echo "coverage: $(wc -l < "$out/builds.txt") builds, $(wc -l < "$out/runs.txt") runs"
# Top-level builds go one at a time before the unit builds, because the
# Verilator front end alone needs about 4 GB and was killed for lack of memory
# when it ran beside them
grep -E '^tb( |_-G)' "$out/builds.txt" > "$out/builds.top.txt"
grep -vE '^tb( |_-G)' "$out/builds.txt" > "$out/builds.unit.txt"
# shellcheck disable=SC2016
xargs -P 1 -L 1 bash -c 'build_one "$@"' _ < "$out/builds.top.txt"
# shellcheck disable=SC2016
xargs -P "$build_jobs" -L 1 bash -c 'build_one "$@"' _ < "$out/builds.unit.txt"
failed=0
while read -r key _rest; do
  cat "$out/$key.result"
  grep -q '^PASS' "$out/$key.result" || failed=$((failed + 1))
done < "$out/builds.txt"
echo "coverage: builds done after $(($(date +%s) - start)) s"

# shellcheck disable=SC2016
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ < "$out/runs.txt"
: > "$out/results.txt"
while read -r tag kind _rest; do
  cat "$out/$tag.result"
  grep -q '^PASS' "$out/$tag.result" || failed=$((failed + 1))
  [ "$kind" = top ] && cat "$out/$tag.result" >> "$out/results.txt"
done < "$out/runs.txt"
echo "coverage: runs done after $(($(date +%s) - start)) s"

# Merge, annotate, report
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
rm -rf "$out/annotated"
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  > "$out/logs/annotate.log" 2>&1 || echo "coverage: annotation failed, see $out/logs/annotate.log"

python3 cov/report.py "$out/merged.dat" --exclusions cov/exclusions.txt \
  --uncovered "$out/uncovered.txt" --since "$out/started" || status=1
python3 cov/cover_points.py --plan cov/cover_points.txt --results "$out/results.txt" \
  > "$out/cover_points.txt" || status=1
grep -E '^MISS|met$|^cover points' "$out/cover_points.txt"

echo "coverage: uncovered ranges in $out/uncovered.txt, annotated sources in $out/annotated"
echo "coverage: wall time $(($(date +%s) - start)) s"
if [ $failed -gt 0 ]; then
  echo "coverage: $failed builds or runs failed"
  status=1
fi
exit $status
