#!/usr/bin/env bash
# Counts PASS and FAIL lines of every test log; known failures do not fail the run.
set -u
results=$1
known=$2
pass=0
fail=0
knownfail=0
shopt -s nullglob

# A known failure is named at the head of a bullet of the known-issues list, before its colon
known_names=$(grep -E '^- ``' "$known" 2>/dev/null | sed 's/:.*//' | grep -o '``[A-Za-z0-9_]*``' | tr -d '`')
logs=("$results"/*.log)
if [ ${#logs[@]} -eq 0 ]; then
  echo "no test results in $results"
  echo "0 passed, 1 failed"
  exit 1
fi
for log in "${logs[@]}"; do
  name=$(basename "$log" .log)
  if grep -q "^PASS" "$log" && ! grep -q "^FAIL" "$log"; then
    pass=$((pass + 1))
  elif grep -qxF -- "$name" <<< "$known_names"; then
    echo "KNOWN $name"
    knownfail=$((knownfail + 1))
  else
    echo "FAIL $name"
    fail=$((fail + 1))
  fi
done
[ "$knownfail" -gt 0 ] && echo "$knownfail known failures, listed in doc/known_issues.rst"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
