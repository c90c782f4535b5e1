#!/usr/bin/env bash
# Runs one registered test target and records its result. A test passes when
# its target succeeds and its last "N passed, M failed" line has M = 0 and N > 0.
set -uo pipefail

name=$1
out=$2
shift 2

mkdir -p "$(dirname "$out")"
log=${out%.result}.log
start=$SECONDS
"$@" > "$log" 2>&1
status=$?
elapsed=$((SECONDS - start))

summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
if [[ $status -ne 0 ]]; then
  result="FAIL exit $status${summary:+ ($summary)}"
elif [[ -z $summary ]]; then
  result="FAIL no summary line"
else
  read -r passed _ failed _ <<< "$summary"
  if [[ $failed -ne 0 || $passed -eq 0 ]]; then
    result="FAIL ($summary)"
  else
    result="PASS ($summary)"
  fi
fi

result+=", $elapsed s"
echo "$result" > "$out"
echo "$name: $result"
if [[ $result != PASS* ]]; then
  grep -E '%(Error|Fatal)|FAIL|[Ee]rror' "$log" | head -n 15 | sed 's/^/  /'
  echo "  log: $log"
fi
