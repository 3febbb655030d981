#!/usr/bin/env bash
# Judge one simulation run: usage judge_test.sh TEST SEED EXIT_STATUS LOG [STATUS_FILE]
# Prints one line, PASS or FAIL with the reason. A run passes only if the simulator exited with 0 and the testbench
# printed a line beginning with TEST PASSED and none beginning with TEST FAILED. Poppy's status file begins with
# "refused" when the sources did not build, and such a failure is called a build error.
set -u
test_name=$1
seed=$2
status=$3
log=$4
status_file=${5:-}

if [ ! -s "$log" ]; then
  echo "FAIL $test_name seed $seed: no log"
elif [ "$status" -eq 124 ]; then
  echo "FAIL $test_name seed $seed: time-out"
elif [ "$status" -ne 0 ]; then
  first_error=$(grep -m1 -E '^(ERROR|Error|FATAL|%Error)' "$log" || grep -v '^\s*$' "$log" | tail -1)
  if [ -n "$status_file" ] && [ -s "$status_file" ] && [ "$(head -1 "$status_file" | cut -d' ' -f1)" = refused ]; then
    echo "FAIL $test_name seed $seed: build error, simulator exit $status (${first_error:0:160})"
  else
    echo "FAIL $test_name seed $seed: simulator exit $status (${first_error:0:160})"
  fi
elif grep -q '^TEST FAILED' "$log"; then
  echo "FAIL $test_name seed $seed: $(grep -m1 '^TEST FAILED' "$log" | cut -c1-160)"
elif ! grep -q '^TEST PASSED' "$log"; then
  echo "FAIL $test_name seed $seed: no TEST PASSED line"
else
  echo "PASS $test_name seed $seed"
fi
