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
cp -r rtl dv syn sw Makefile "$tree"/

tests=("$@")
if [[ ${#tests[@]} -eq 0 ]]; then
  read -ra tests <<< "$(make -s --no-print-directory help | sed -n 's/^tests: //p')"
fi
echo "coverage: ${#tests[@]} tests, $jobs at a time, logs in $out/logs"
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c \
  'if timeout 1200 make -C "$1" "$2" > "$3/$2.log" 2>&1; then echo pass; else echo "fail $2"; fi' \
  _ "$tree" {} "$out/logs" > "$out/tests.txt"

verilator_coverage --write "$out/merged.dat" "$COVERAGE_DATA"/*.dat
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat"
verilator_coverage --report summary,hier "$out/merged.dat" > "$out/summary.txt"

# modules of each unit, from the folders of the RTL; the report names a
# parameterized module with a suffix after two underscores
for file in $(find rtl -name '*.sv' | grep -Ev '^rtl/(chk|pkg|if)/'); do
  unit=${file#rtl/}
  unit=${unit#readout/}
  unit=${unit%%/*}
  sed -n "s/^module \([a-z0-9_]*\).*/\1 $unit/p" "$file"
done > "$out/units.txt"

awk -v target="$target" '
  FNR == NR { unit[$1] = $2; next }
  /^Design Unit Coverage Summary/ { design = 1; next }
  design && /^  [^ ]/ { module = $1; sub(/__.*/, "", module); next }
  design && module in unit && /line|branch/ {
    split($0, count, /[(\/)]/)
    hit[unit[module], $1] += count[2]
    all[unit[module], $1] += count[3]
    units[unit[module]]
  }
  function percent(u, kind) { return all[u, kind] ? 100 * hit[u, kind] / all[u, kind] : 100 }
  END {
    printf "coverage per unit, target %d%% of lines and branches\n", target
    printf "  %-16s %-22s %-22s\n", "unit", "line", "branch"
    for (u in units) {
      low = percent(u, "line") < target || percent(u, "branch") < target
      failed += low
      printf "  %-16s %5.1f%% (%5d/%5d)   %5.1f%% (%5d/%5d)%s\n", u, percent(u, "line"), hit[u, "line"],
        all[u, "line"], percent(u, "branch"), hit[u, "branch"], all[u, "branch"], low ? "  below target" : "" | "sort"
    }
    close("sort")
    exit failed > 0
  }' "$out/units.txt" "$out/summary.txt" > "$out/report.txt"
below=$?

user=$(grep -a $'\x01page\x02v_user' "$out/merged.dat" | awk '{ all++; hit += ($NF > 0) } END { printf "%d of %d", hit, all }')
{
  echo "user cover points hit: $user"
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
if [[ ! -s $out/merged.dat ]]; then
  echo "no coverage data was written" >> "$out/report.txt"
  blocking=1
fi
cat "$out/report.txt"
exit $blocking
