#!/usr/bin/env bash
# Usage: summarize.sh TEST...
# Counts results. A failing test listed in dv/known_issues.txt is reported
# but does not fail the run; any other failure or a missing result does.
set -u
dir=${BUILD:-build}/results
known=dv/known_issues.txt
passed=0
failed=0
known_failed=0
for t in "$@"; do
  status=$(cat "$dir/$t.status" 2>/dev/null || echo "no result")
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    if grep -q "^$t " "$known" 2>/dev/null; then
      echo "NOTE $t passes but is listed as a known issue"
    fi
  elif grep -q "^$t " "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "KNOWN $t: $status ($(grep "^$t " "$known" | cut -d' ' -f2-))"
  else
    failed=$((failed + 1))
    echo "FAILED $t: $status"
  fi
done
echo "slowest tests, wall seconds:"
for t in "$@"; do
  [ -f "$dir/$t.seconds" ] && echo "$(cat "$dir/$t.seconds") $t"
done | sort -rn | head -n 10 | sed 's/^/    /'
echo "known issues failing: $known_failed"
echo "$passed passed, $((failed + known_failed)) failed"
[ "$failed" -eq 0 ]
