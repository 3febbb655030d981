#!/usr/bin/env bash
# Collect run results: usage summarize_tests.sh RESULT_DIR LABEL [--no-top] TEST/SEED...
# A run without a result, a test with no seed (TEST/none) and --no-top each count as failed. The last line gives
# the totals.
set -u
result_dir=$1
label=$2
shift 2

passed=0
failed=0
for run in "$@"; do
  case $run in
    --no-top)
      echo "FAIL no top-level test is listed in dv/tests.mk (TOP_TESTS)"
      failed=$((failed + 1))
      continue
      ;;
  esac
  test_name=${run%/*}
  seed=${run##*/}
  if [ "$seed" = none ]; then
    echo "FAIL $test_name: no seed in dv/tests.mk"
    failed=$((failed + 1))
    continue
  fi
  result="$result_dir/$test_name/seed$seed.result"
  if [ -s "$result" ] && grep -q '^PASS ' "$result"; then
    passed=$((passed + 1))
  else
    if [ -s "$result" ]; then
      cat "$result"
    else
      echo "FAIL $test_name seed $seed: no result"
    fi
    failed=$((failed + 1))
  fi
done

if [ $((passed + failed)) -eq 0 ]; then
  echo "$label: no test ran"
  echo "$label: 0 passed, 1 failed"
  exit 1
fi
echo "$label: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
