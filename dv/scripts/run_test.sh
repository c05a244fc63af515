#!/usr/bin/env bash
# Usage: run_test.sh NAME TIMEOUT_SECONDS COMMAND...
# Runs one test binary and records pass or fail and the wall time. A test
# passes only when it exits 0 and its log ends with a line "RESULT PASS".
# A Verilated binary built with coverage writes $BUILD/coverage/NAME.dat.
set -u
name=$1
limit=$2
shift 2
build=${BUILD:-build}
dir=$build/results
mkdir -p "$dir"
log=$dir/$name.log
coverage=$build/coverage/$name.dat
mkdir -p "$build/coverage"
rm -f "$coverage"

# Only a Verilated binary takes the coverage file option, so it is added
# where the binary holds Verilator's option parser.
binary=$(command -v "$1" || true)
if [ -n "$binary" ] && grep -qs 'verilator+coverage+file+' "$binary"; then
  set -- "$@" "+verilator+coverage+file+$coverage"
fi

# The Verilated top level samples its assertions in one large frame, which
# overflows the usual 8 MB stack in some test groups.
ulimit -s unlimited 2>/dev/null || ulimit -s 262144
start=$SECONDS
if timeout "$limit" "$@" >"$log" 2>&1; then
  rc=0
else
  rc=$?
fi
elapsed=$((SECONDS - start))
echo "$elapsed" >"$dir/$name.seconds"
if [ "$rc" -eq 0 ] && grep -q '^RESULT PASS$' "$log" && ! grep -q '^RESULT FAIL' "$log"; then
  echo pass >"$dir/$name.status"
  echo "PASS $name, $elapsed s"
else
  if [ "$rc" -eq 124 ]; then why="wall-clock time-out"; else why="exit $rc"; fi
  echo "fail ($why)" >"$dir/$name.status"
  echo "FAIL $name ($why), $elapsed s, log $log"
  tail -n 15 "$log" | sed 's/^/    /'
fi
exit 0
