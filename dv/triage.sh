#!/usr/bin/env bash
# Sorts a failed run into a listed known issue or a failure.
# Usage: triage.sh LIST NAME LOG RC FAIL_LINE_ERE [IGNORE_ERE]  (prints KNOWN or FAIL and a reason)
#        triage.sh --check LIST                      (fails on a malformed entry)
#        triage.sh --entries LIST NAME               (the test's EREs, one a line)
#        triage.sh --names LIST                      (the listed tests)
set -u

# Fields of each entry: name, ERE, reason, split on " | "; the ERE may hold "|"
fields() {
  awk '
    /^[[:space:]]*(#|$)/ { next }
    {
      count = split($0, part, / \| /)
      name = part[1]
      gsub(/^[[:space:]]+|[[:space:]]+$/, "", name)
      ere = part[2]
      for (i = 3; i < count; i++) ere = ere " | " part[i]
      reason = count >= 3 ? part[count] : ""
      gsub(/^[[:space:]]+|[[:space:]]+$/, "", reason)
      printf "%d\t%s\t%s\t%s\n", NR, name, ere, reason
    }' "$1"
}

if [ "${1:-}" = --check ]; then
  list=$2
  [ -f "$list" ] || { echo "known issues: no file $list"; exit 1; }
  bad=0
  while IFS=$'\t' read -r number name ere reason; do
    if [ -z "$name" ] || [ -z "$ere" ] || [ -z "$reason" ]; then
      echo "known issues: $list:$number needs 'name | ERE | reason'"
      bad=1
      continue
    fi
    grep -qE -- "$ere" /dev/null
    if [ $? -eq 2 ]; then
      echo "known issues: $list:$number has an ERE that grep cannot read: $ere"
      bad=1
    fi
  done < <(fields "$list")
  exit $bad
fi

if [ "${1:-}" = --names ]; then
  fields "$2" | cut -f2 | sort -u
  exit 0
fi

entries() {
  fields "$1" | awk -F'\t' -v name="$2" '$2 == name { print $3 }'
}

if [ "${1:-}" = --entries ]; then
  entries "$2" "$3"
  exit 0
fi

list=$1 name=$2 log=$3 rc=$4 fail_line=$5 ignore=${6:-}
fail() {
  echo "FAIL $*"
  exit 0
}

# A run that did not end by itself with its closing line is never a known issue
[ -f "$log" ] || fail "no log"
[ "$rc" -eq 124 ] && fail "timed out"
[ "$rc" -gt 128 ] && fail "ended by signal $((rc - 128))"
grep -qE '^[0-9]+ passed, [0-9]+ failed' "$log" || fail "no closing line 'N passed, N failed'"

failures=$(grep -E -- "$fail_line" "$log")
[ -n "$ignore" ] && failures=$(echo "$failures" | grep -vE -- "$ignore")
[ -n "$failures" ] || fail "no failure line, exit status $rc"

patterns=$(mktemp)
entries "$list" "$name" > "$patterns"
if [ ! -s "$patterns" ]; then
  rm -f "$patterns"
  fail "not listed: $(echo "$failures" | head -1)"
fi

# Every failure line must match one of the test's EREs
unlisted=$(echo "$failures" | grep -vE -f "$patterns")
rm -f "$patterns"
if [ -n "$unlisted" ]; then
  fail "$(echo "$unlisted" | wc -l) unlisted failure lines, first: $(echo "$unlisted" | head -1)"
fi
echo "KNOWN $(echo "$failures" | wc -l) failure lines, all listed"
