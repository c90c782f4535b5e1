#!/usr/bin/env bash
# Runs the mutants of dv/mutants/mutants.tsv, each on its own copy of the
# repository in build/mutants/<id>/, and writes build/mutants/report.txt.
#   run.sh [id ...]     all rows, or only the rows named
# A mutant is killed when its test reports a failure, survived when the test
# passes, and invalid when it does not build, times out on the wall clock, stops
# without reporting a failure or its line is gone. A row whose test fails without the mutant is blocked and not run.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$(pwd)
out=$root/build/mutants
table=$root/dv/mutants/mutants.tsv
waivers=$root/dv/mutants/waivers.txt
export out table root
export limit=${MUTANT_TIMEOUT:-2400}
jobs=${MUTANT_JOBS:-$(nproc)}

build_error='%Error: Exiting due to|%Error: Command Failed|%Error: .* exited with|build failed'
build_error+='|^%(Error|Warning)[-A-Z0-9_]*: [^ ]+:[0-9]+:[0-9]+: |\.(c|cpp|h):[0-9]+:[0-9]+: error:'
export build_error
export failure='Assertion failed|%Fatal|Verilog \$stop|FAIL|[1-9][0-9]* failed'

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root"/{rtl,dv,syn,sw,formal,Makefile} "$1"/
}
export -f copy_tree

# the test without any mutant, run once by the first row that needs it
baseline() {
  local test=$1 name one result fresh=1
  # a pass in make test on the tree as it is now stands for the baseline
  for one in $test; do
    result=$root/build/test/$one.result
    if ! grep -qs '^PASS' "$result" \
      || [[ -n $(find "$root"/{rtl,dv,syn,sw,formal,Makefile} -newer "$result" -print -quit) ]]; then
      fresh=0
    fi
  done
  if [[ $fresh -eq 1 ]]; then
    echo pass
    return
  fi
  name=$(tr " " "+" <<< "$1")
  (
    flock 9
    [[ -f $out/baseline/$name.status ]] && exit
    # each test list gets its own tree, so that baselines sharing a target never build it together
    copy_tree "$out/baseline/$name.tree"
    # shellcheck disable=SC2086
    if timeout "$limit" make -C "$out/baseline/$name.tree" COVERAGE=0 $test > "$out/baseline/$name.log" 2>&1; then
      echo pass > "$out/baseline/$name.status"
    else
      echo fail > "$out/baseline/$name.status"
    fi
  ) 9> "$out/baseline/$name.lock"
  cat "$out/baseline/$name.status"
}
export -f baseline

run_one() {
  local id=$1 row file line unit class old new test dir target status summary
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ file line unit class old new test <<< "$row"
  dir=$out/$id
  result() {
    printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$class" "$1" "$2" "$test" > "$out/$id.result"
  }

  if [[ $(baseline "$test") != pass ]]; then
    result blocked "the test fails without the mutant"
    return
  fi

  # the line as drawn, or the one line with its text if the line moved; runs of blanks
  # compare as one, so that a line realigned by the formatter is still found
  copy_tree "$dir"
  target=$(awk -v n="$line" -v old="$old" '
    BEGIN { gsub(/[ \t]+/, " ", old) }
    { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]*\/\/.*$/, "", t); sub(/[ \t]+$/, "", t); gsub(/[ \t]+/, " ", t) }
    t == old { hits++; found = FNR; if (FNR == n) exact = FNR }
    END { print exact ? exact : (hits == 1 ? found : 0) }' "$dir/$file")
  if [[ $target -eq 0 ]]; then
    result invalid "line gone"
    return
  fi
  awk -v n="$target" -v new="$new" 'FNR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) new } 1' \
    "$dir/$file" > "$dir/$file.mutant" && mv "$dir/$file.mutant" "$dir/$file"

  # shellcheck disable=SC2086
  timeout "$limit" make -C "$dir" COVERAGE=0 $test > "$out/$id.log" 2>&1
  status=$?
  summary=$(grep -oE '[0-9]+ passed, [0-9]+ failed' "$out/$id.log")
  if [[ $status -eq 124 ]]; then
    result invalid "wall-clock time-out after ${limit}s"
  elif grep -qE "$build_error" "$out/$id.log"; then
    result invalid "build error"
  elif [[ $status -ne 0 ]] && grep -qE "$failure" "$out/$id.log"; then
    result killed "line $target, make exit $status"
  elif [[ $status -ne 0 ]]; then
    result invalid "the test stopped without reporting a failure"
  elif [[ -z $summary ]]; then
    result invalid "no summary line"
  elif grep -qvE ' 0 failed$' <<< "$summary"; then
    result killed "line $target, a failed check"
  else
    result survived "line $target"
  fi
  rm -rf "$dir/build"
}
export -f run_one

mkdir -p "$out"
ids=("$@")
if [[ ${#ids[@]} -eq 0 ]]; then
  mapfile -t ids < <(awk -F'\t' '!/^#/ { print $1 }' "$table")
fi

rm -rf "$out/baseline"
mkdir -p "$out/baseline"
for id in "${ids[@]}"; do rm -f "$out/$id.result"; done
echo "mutants: ${#ids[@]} rows, $jobs at a time"
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

# report
if [[ $(grep -cvE '^\s*(#|$)' "$waivers") -gt 2 ]] || awk '!/^\s*(#|$)/ && NF < 2 { bad = 1 } END { exit !bad }' "$waivers"; then
  echo "mutants: $waivers holds more than two waivers or one without a reason"
  exit 1
fi
awk -F'\t' -v waivers="$waivers" -v known="$root/dv/known_issues.txt" '
  BEGIN {
    while ((getline line < waivers) > 0) {
      if (line ~ /^[ \t]*(#|$)/) continue
      split(line, field, /[ \t]+/)
      reason[field[1]] = substr(line, length(field[1]) + 2)
    }
    while ((getline line < known) > 0) {
      if (line ~ /^mutant_/) {
        split(line, field, /[ \t]+/)
        listed[substr(field[1], 8)]
      }
    }
  }
  {
    status = $4
    if (status == "survived" && ($1 in reason)) status = "waived"
    note = (status != "killed" && status != "waived" && ($1 in listed)) ? "  [known issue]" : ""
    printf "%-4s %-16s %-8s %-9s %s%s\n", $1, $2, $3, status, (status == "waived" ? reason[$1] : $5), note
    units[$2]
    if (status == "killed") { killed[$2]++; passed++ } else if (note != "") knownfail++; else if (status != "waived") failed++
    if (status == "killed" || status == "survived" || status == "waived") ran[$2]++
    if (status == "survived") survivors = survivors " " $1
  }
  END {
    print ""
    print "kill rate per unit (killed of the mutants that ran)"
    for (unit in units) printf "  %-16s %d of %d\n", unit, killed[unit], ran[unit] | "sort"
    close("sort")
    print "survivors:" (survivors == "" ? " none" : survivors)
    printf "known issues: %d listed mutants not killed, counted apart from the line below\n", knownfail
    printf "%d passed, %d failed\n", passed, failed
  }' "$out"/*.result > "$out/report.txt"
cat "$out/report.txt"
grep -q ', 0 failed$' "$out/report.txt"
