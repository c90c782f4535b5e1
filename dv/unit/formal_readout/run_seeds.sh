#!/usr/bin/env bash
# Runs the harness testbench once per build and seed, then checks that every reach condition of
# the harnesses was hit in at least one run.
# Usage: run_seeds.sh <build dir> <seconds per run> <credits>:<seed>...
set -uo pipefail

build=$1
limit=$2
shift 2

passed=0
failed=0
declare -A hits

for run in "$@"; do
  credits=${run%%:*}
  seed=${run##*:}
  dir=$build/credits$credits/seed$seed
  mkdir -p "$dir"
  (cd "$dir" && timeout "$limit" ../obj/sim +verilator+rand+reset+2 +verilator+seed+"$seed") \
    > "$dir/run.log" 2>&1
  status=$?

  if [[ $status -eq 0 ]] && grep -q '^run done' "$dir/run.log"; then
    passed=$((passed + 1))
    echo "credits $credits, seed $seed: PASS"
  else
    failed=$((failed + 1))
    echo "credits $credits, seed $seed: FAIL (exit $status), log $dir/run.log"
    grep -E '%(Error|Fatal)' "$dir/run.log" | head -n 4 | sed 's/^/  /'
  fi

  while read -r _ harness index _ count; do
    key="$harness $index"
    hits[$key]=$((${hits[$key]:-0} + count))
  done < <(grep '^reach ' "$dir/run.log")
done

# every reach condition, hit in some run
if [[ -z ${hits[*]+set} ]]; then
  failed=$((failed + 1))
  echo "no reach counts in any run"
  hits=([none]=0)
fi
while read -r key; do
  if [[ ${hits[$key]} -gt 0 ]]; then
    passed=$((passed + 1))
    echo "reach $key: ${hits[$key]} hits"
  else
    failed=$((failed + 1))
    echo "reach $key: never hit, FAIL"
  fi
done < <(printf '%s\n' "${!hits[@]}" | sort)

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
