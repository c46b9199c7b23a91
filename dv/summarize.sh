#!/bin/sh
# prints each failure and the closing count; a test without a result file failed.
# tests listed in dv/known_failures.txt (name, then its reason) are counted
# apart and do not fail the run
results=$1
shift
passed=0
failed=0
known=0
for name in "$@"; do
  outcome=fail
  [ -f "$results/$name.result" ] && outcome=$(cat "$results/$name.result")
  if [ "$outcome" = pass ]; then
    passed=$((passed + 1))
  elif awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' dv/known_failures.txt 2>/dev/null; then
    known=$((known + 1))
    echo "known issue, failed: $name"
  else
    failed=$((failed + 1))
    echo "FAILED: $name"
  fi
done
echo "known issues: $known listed tests failed"
echo "test: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
