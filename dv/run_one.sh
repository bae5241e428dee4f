#!/usr/bin/env bash
# Run one simulation binary and record its verdict.
# Usage: run_one.sh NAME SIM LOG RESULT [PLUSARGS...]
# The verdict is PASS only when the binary exits 0 and printed "TEST PASSED"; a missing
# binary, a crash, a time-out or a missing pass line is FAIL.
name=$1; sim=$2; log=$3; result=$4; shift 4
limit=${TEST_TIME_LIMIT:-900}
mkdir -p "$(dirname "$result")"
if [ ! -x "$sim" ]; then
  echo "FAIL $name (no simulation binary: build failed)" > "$result"
  cat "$result"
  exit 0
fi
timeout "$limit" "$sim" "$@" > "$log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
  echo "PASS $name" > "$result"
elif [ $rc -eq 124 ]; then
  echo "FAIL $name (time-out after ${limit} s)" > "$result"
else
  echo "FAIL $name (exit $rc)" > "$result"
fi
cat "$result"
