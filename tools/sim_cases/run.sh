#!/usr/bin/env bash
# Runs nba_loop.sv in Poppy and in Verilator with loops kept (1) and unrolled (8).
# Usage: tools/sim_cases/run.sh [BUILD_DIR]
set -u
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/sim_cases}
mkdir -p "$out"
out=$(cd "$out" && pwd)
sim=${SIM:-poppy}
status=0

passed() {
  [ "$1" -eq 0 ] && grep -q '^nba_loop: 0 errors' "$2"
}

echo "$here/nba_loop.sv" > "$out/nba_loop.f"
"$sim" sim -f "$out/nba_loop.f" --top nba_loop --seed 1 > "$out/poppy.log" 2>&1
rc=$?
if passed $rc "$out/poppy.log"; then
  echo "sim-cases: Poppy keeps every write"
else
  echo "sim-cases: FAIL, Poppy lost a write or did not finish ($out/poppy.log)"
  status=1
fi

for unroll in 1 8; do
  rm -rf "$out/unroll$unroll"
  if ! verilator --binary --timing --assert --unroll-count "$unroll" -Wno-fatal -Wno-lint -Wno-style \
    --top-module nba_loop "$here/nba_loop.sv" --Mdir "$out/unroll$unroll" -o Vnba_loop \
    > "$out/build$unroll.log" 2>&1; then
    echo "sim-cases: FAIL, Verilator build with --unroll-count $unroll ($out/build$unroll.log)"
    status=1
    continue
  fi
  "$out/unroll$unroll/Vnba_loop" > "$out/verilator$unroll.log" 2>&1
  rc=$?
  if passed $rc "$out/verilator$unroll.log"; then
    echo "sim-cases: Verilator with --unroll-count $unroll keeps every write"
  elif [ "$unroll" = 1 ]; then
    echo "sim-cases: Verilator with --unroll-count 1 loses writes, as expected of $(verilator --version | cut -d' ' -f1-2)"
  else
    echo "sim-cases: FAIL, Verilator with --unroll-count $unroll loses writes ($out/verilator$unroll.log)"
    status=1
  fi
done
exit $status
