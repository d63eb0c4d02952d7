#!/usr/bin/env bash
# Runs every proof under formal/ in parallel; fails unless every task passes.
# Usage: run.sh [BUILD_DIR]
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-build/formal}
mkdir -p "$build"
build=$(cd "$build" && pwd)
export TMPDIR=/tmp

command -v sby >/dev/null || { echo "formal: sby not found"; exit 1; }

mapfile -t files < <(cd "$root" && find formal -name '*.sby' | sort)
if [ ${#files[@]} -eq 0 ]; then
  echo "formal: no proof found"
  exit 1
fi

# One job per file, each with its own log
declare -A pids
for file in "${files[@]}"; do
  name=$(basename "$file" .sby)
  (cd "$root/$(dirname "$file")" && sby -f --prefix "$build/$name" "$name.sby") \
    > "$build/$name.log" 2>&1 &
  pids[$name]=$!
done

# sby exits 0 only when every task of the file passed; UNKNOWN, FAIL and ERROR are not 0
failed=0
for name in $(printf '%s\n' "${!pids[@]}" | sort); do
  wait "${pids[$name]}"
  rc=$?
  grep -E 'DONE \(' "$build/$name.log" | sed -E 's/^SBY +[0-9:]+ +/  /'
  if [ $rc -eq 0 ]; then
    echo "PASS  $name"
  else
    echo "FAIL  $name rc=$rc ($build/$name.log)"
    failed=$((failed + 1))
  fi
done

echo "${#files[@]} proof files, $failed failed"
[ $failed -eq 0 ]
