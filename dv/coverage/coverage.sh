#!/usr/bin/env bash
# Builds and runs the registered tests with line and user coverage on a copy of
# the repository in build/coverage/tree/, merges the results with
# verilator_coverage and reports line and branch coverage per unit.
#   coverage.sh [test ...]    all registered tests, or only those named
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
out=$root/build/coverage
tree=$out/tree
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

COVERAGE_VERILATOR=$(command -v verilator)
export COVERAGE_VERILATOR COVERAGE_DATA=$out/data COVERAGE_EXCLUSIONS=$out/exclusions.vlt
export PATH=$root/dv/coverage/bin:$PATH
rm -rf "$tree" "$COVERAGE_DATA" "$out/logs"
mkdir -p "$tree" "$COVERAGE_DATA" "$out/logs"
{
  echo '`verilator_config'
  grep -hv '^`verilator_config' dv/coverage/exclusions*.vlt
} > "$COVERAGE_EXCLUSIONS"
cp -r rtl dv syn sw formal Makefile "$tree"/

tests=("$@")
if [[ ${#tests[@]} -eq 0 ]]; then
  # the reruns of a top test at seeds 2 and 3 reach the lines of its seed-1 run, so coverage takes only
  # that run and saves their time
  read -ra tests <<< "$(make -s --no-print-directory help | sed -n 's/^tests: //p' | tr ' ' '\n' |
    grep -vE '_seed[0-9]+$' | tr '\n' ' ')"
fi
echo "coverage: ${#tests[@]} tests, $jobs at a time, logs in $out/logs"
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c \
  'if timeout 1200 make -C "$1" "$2" > "$3/$2.log" 2>&1; then echo pass; else echo "fail $2"; fi' \
  _ "$tree" {} "$out/logs" > "$out/tests.txt"

verilator_coverage --write "$out/merged.dat" "$COVERAGE_DATA"/*.dat
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat"
verilator_coverage --report summary,hier "$out/merged.dat" > "$out/summary.txt"

python3 dv/coverage/per_unit.py "$out/merged.dat" "$target" > "$out/report.txt"
below=$?

{
  echo "tests that failed (their coverage still counts): $(grep -c '^fail' "$out/tests.txt")"
  grep '^fail' "$out/tests.txt" | sed 's/^fail /  /'
} >> "$out/report.txt"

# a unit below target fails the run unless the known-issues list names it as coverage_<unit>
blocking=0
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
  echo "no coverage data was written" >> "$out/report.txt"
  blocking=1
fi
units=$(grep -cE '^  [a-z_]+ +[0-9.]+%' "$out/report.txt")
echo "coverage: $((units - low)) units at or above target, $low below, $([[ $blocking -eq 0 ]] && echo pass || echo fail)" \
  >> "$out/report.txt"
cat "$out/report.txt"
exit $blocking
