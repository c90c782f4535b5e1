#!/usr/bin/env bash
# Prints the test table and the closing count; fails when a test that is not
# listed in the known-issues file did not pass.
set -uo pipefail

results=$1
known_file=$2
shift 2

declare -A known=()
if [[ -f $known_file ]]; then
  while read -r name reason; do
    [[ -z $name || $name == \#* ]] && continue
    known[$name]=$reason
  done < "$known_file"
fi

passed=0
failed=0
blocking=0
mkdir -p "$results"
exec 3>&1 > "$results/summary.txt"
echo "test summary"
for name in "$@"; do
  result="FAIL no result"
  if [[ -f $results/$name.result ]]; then
    result=$(< "$results/$name.result")
  fi
  note=""
  if [[ $result == PASS* ]]; then
    passed=$((passed + 1))
    [[ -n ${known[$name]+set} ]] && note="  [listed as a known issue but passes]"
  else
    failed=$((failed + 1))
    if [[ -n ${known[$name]+set} ]]; then
      note="  [known issue: ${known[$name]}]"
    else
      blocking=$((blocking + 1))
    fi
  fi
  printf '  %-28s %s%s\n' "$name" "$result" "$note"
done
if [[ $# -eq 0 ]]; then
  echo "  no test is registered in dv/mk/*.mk"
fi
echo "known issues: $((failed - blocking)) listed tests failed, counted apart from the line below"
echo "$passed passed, $blocking failed"
exec >&3 3>&-
cat "$results/summary.txt"

if [[ $# -eq 0 || $blocking -ne 0 ]]; then
  exit 1
fi
