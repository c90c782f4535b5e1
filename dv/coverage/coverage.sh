#!/usr/bin/env bash
# Merges the coverage data that the tests left in build/coverage/data/ and reports line and branch
# coverage per unit. A test that left no data runs first, unless the known-issues list names it.
#   coverage.sh test...
set -uo pipefail
cd "$(dirname "$0")/../.."
out=build/coverage
data=$out/data
target=90
jobs=${COVERAGE_JOBS:-$(nproc)}
known=dv/known_issues.txt

# every exclusion carries a reason on the comment line above it
for file in dv/coverage/exclusions*.vlt; do
  if awk '/^coverage_off/ && prev !~ /^\/\/ *[^ ]/ { bad = 1 } { prev = $0 } END { exit !bad }' "$file"; then
    echo "coverage: an exclusion in $file has no reason"
    exit 1
  fi
done

tests=("$@")
if [[ ${#tests[@]} -eq 0 ]]; then
  echo "coverage: no test given"
  exit 1
fi
mkdir -p "$data"
rm -f "$out/merged.dat" "$out/merged.info" "$out/summary.txt" "$out/report.txt"

listed() {
  grep -qE "^$1( |$)" "$known"
}

# tests without data, except those of the known-issues list, which a failure leaves without data
missing=()
for test in "${tests[@]}"; do
  compgen -G "$data/$test.*.dat" > /dev/null || listed "$test" || missing+=("$test")
done
echo "coverage: ${#tests[@]} tests, ${#missing[@]} without data run now, $jobs at a time"
if [[ ${#missing[@]} -gt 0 ]]; then
  printf 'build/test/%s.result\n' "${missing[@]}" \
    | xargs -P "$jobs" -n 1 make --no-print-directory > "$out/runs.log" 2>&1
fi

files=()
empty=()
for test in "${tests[@]}"; do
  found=("$data/$test".*.dat)
  if [[ -e ${found[0]} ]]; then
    files+=("${found[@]}")
  else
    empty+=("$test")
  fi
done

verilator_coverage --write "$out/merged.dat" "${files[@]}"
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat"
verilator_coverage --report summary,hier "$out/merged.dat" > "$out/summary.txt"

python3 dv/coverage/per_unit.py "$out/merged.dat" "$target" > "$out/report.txt"
below=$?

blocking=0
{
  failed=()
  for test in "${tests[@]}"; do
    grep -qs '^PASS' "build/test/$test.result" || failed+=("$test")
  done
  echo "tests that failed (their coverage still counts): ${#failed[@]}"
  [[ ${#failed[@]} -eq 0 ]] || printf '  %s\n' "${failed[@]}"
  echo "tests without coverage data: ${#empty[@]}"
} >> "$out/report.txt"
for test in "${empty[@]}"; do
  if listed "$test"; then
    echo "  $test, listed as a known issue" >> "$out/report.txt"
  else
    echo "  $test" >> "$out/report.txt"
    blocking=1
  fi
done

# a unit below target fails the run unless the known-issues list names it as coverage_<unit>
if [[ $below -ne 0 ]]; then
  while read -r unit; do
    if grep -qE "^coverage_$unit( |$)" "$known"; then
      echo "$unit below target, listed as a known issue" >> "$out/report.txt"
    else
      echo "$unit below target" >> "$out/report.txt"
      blocking=1
    fi
  done < <(awk '/below target$/ { print $1 }' "$out/report.txt")
fi
# every cover point of the checkers and testbenches must be hit
if grep -q '^  not hit: ' "$out/report.txt"; then
  echo "cover points not hit" >> "$out/report.txt"
  blocking=1
fi
low=$(grep -cE '^  [a-z_]+ .*%.*below target$' "$out/report.txt")
if [[ $below -ne 0 && $low -eq 0 ]]; then
  echo "the per-unit report failed" >> "$out/report.txt"
  blocking=1
fi
if [[ ! -s $out/merged.dat ]]; then
  echo "no coverage data was merged" >> "$out/report.txt"
  blocking=1
fi
units=$(grep -cE '^  [a-z_]+ +[0-9.]+%' "$out/report.txt")
echo "coverage: $((units - low)) units at or above target, $low below, $([[ $blocking -eq 0 ]] && echo pass || echo fail)" \
  >> "$out/report.txt"
cat "$out/report.txt"
exit $blocking
