#!/usr/bin/env bash
# Draws mutant lines once and writes dv/mutants/mutants.tsv.
#   draw.sh                 first draw: 15 control and 15 data lines
#   draw.sh add <c> <d>     later draw: adds rows, never touches the existing ones
#   draw.sh add <c> <d> <file>[:<first>-<last>] ...
#                           later draw limited to the lines of those files (or line ranges)
#
# A candidate is an assignment or an if condition in a unit's RTL (rtl/<unit>/ and
# rtl/readout/*/, not the package, interfaces, primitives, checkers or top). Lines
# that name rst_ni are left out because every test kills them, but the assignments inside a
# reset branch stay in, and so do the parameter checks of generate blocks, which cannot build
# once changed. A line is control when it
# names something matching state|ptr|count|credit|valid|ready|req|ack|phase|run|window
# (any case), data otherwise. Each class is shuffled once with shuf on a fixed
# random source. A limited draw keeps that design-wide order and takes the first lines that
# fall in its files. Row k takes the first operator, starting at k modulo the list
# length, that changes the line; a line that no operator changes is passed over
# for the next one in the shuffled order.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
seed=sey-roc-mutants-1
control_re='state|ptr|count|credit|valid|ready|req|ack|phase|run|window'
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT
limits=

if [[ ${1:-} == add ]]; then
  [[ -f $table ]] || { echo "draw: no table to add to"; exit 1; }
  want_control=$2
  want_data=$3
  shift 3
  limits="$*"
else
  [[ ! -f $table ]] || { echo "draw: $table exists, use 'draw.sh add <c> <d>'"; exit 1; }
  want_control=15
  want_data=15
  printf '%s\n' \
    '# Deliberate test bugs for mutation testing, applied only to copies in build/mutants/, never to rtl/.' \
    '# id	file	line	unit	class	old	new	test' > "$table"
fi

# the unit's own tests, as make goals
matcher_runs='matcher_consecutive matcher_backpressure matcher_resets matcher_credit_close matcher_overload
  matcher_shadow matcher_ecc matcher_seu matcher_random_1 matcher_random_2 matcher_random_3'
matcher_runs=$(echo $matcher_runs)
declare -A unit_test=(
  [aligner]=aligner [fast_cmd]=test_fast_cmd [latency_buffer]=tb_latency_buffer
  [link_rx]=link_rx [monitor]=control [pattern]=tb_pattern [selector]=tb_selector
  [slow_control]=control [event_buffer]="$matcher_runs" [event_builder]=test_event_builder
  [trigger_matcher]="$matcher_runs" [coord]=coord [output_share]=output_share
)

# fixed random source, as in the coreutils manual
openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt -md sha256 -in <(head -c 1048576 /dev/zero) \
  -out "$work/random" 2> /dev/null

# candidate lines: file, line, class, text
find rtl -mindepth 2 -name '*.sv' | grep -Ev '^rtl/(pkg|if|prim|chk|top)/' | LC_ALL=C sort \
  | xargs awk -v re="$control_re" '
      {
        text = $0
        sub(/^[ \t]+/, "", text)
        sub(/[ \t]*\/\/.*$/, "", text)
        sub(/[ \t]+$/, "", text)
        if (text ~ /rst_ni/ || text ~ /^(logic|localparam|parameter|input|output|typedef|for) /) next
        if (text ~ /begin : gen_[a-z_]*check$/) next
        if (text !~ /^(end )?(else )?if \(/ && text !~ / (<=|[|&^+-]?=) /) next
        class = (tolower(text) ~ re) ? "control" : "data"
        print FILENAME "\t" FNR "\t" class "\t" text
      }' > "$work/pool"

for limit in $limits; do
  awk -F'\t' -v file="${limit%%:*}" '$1 == file { found = 1; exit } END { exit !found }' "$work/pool" \
    || { echo "draw: no candidate lines in ${limit%%:*}"; exit 1; }
done

# a line is taken by its text, because its stored number moves when the file changes
awk -F'\t' 'NR > 2 { print $2 "\t" $6 }' "$table" > "$work/taken"
# new rows are numbered after the highest id, so a row that left the table never lends its id
count=$(awk -F'\t' 'NR > 2 { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")

# mutate TEXT with the operator list from index K on; prints nothing if none applies
mutate() {
  awk -v text="$1" -v k="$2" '
    function swap(s, from, to,   p) {
      p = index(s, from)
      return p ? substr(s, 1, p - 1) to substr(s, p + length(from)) : ""
    }
    function invert(s,   p) {
      if (s !~ /^(end )?(else )?if \(.*\)( begin)?$/) return ""
      p = index(s, "if (")
      tail = (s ~ / begin$/) ? " begin" : ""
      body = substr(s, p + 4, length(s) - p - 4 - length(tail))
      return substr(s, 1, p - 1) "if (!(" body "))" tail
    }
    function drop_not(s,   i, c) {
      for (i = 1; i <= length(s); i++) {
        c = substr(s, i, 1)
        if (c == "~" || (c == "!" && substr(s, i + 1, 1) != "=")) return substr(s, 1, i - 1) substr(s, i + 1)
      }
      return ""
    }
    function one_to_zero(s) {
      if (index(s, "1'\''b1")) return swap(s, "1'\''b1", "1'\''b0")
      return swap(s, "'\''1", "'\''0")
    }
    function literal(s,   lead, digits) {
      if (!match(s, /[ (,{+*-][0-9]+[ ),;}+*-]/)) return ""
      lead = substr(s, 1, RSTART)
      digits = substr(s, RSTART + 1, RLENGTH - 2)
      return lead (digits + 1) substr(s, RSTART + RLENGTH - 1)
    }
    function apply(op, s) {
      if (op == 0) return swap(s, " == ", " != ")
      if (op == 1) return swap(s, " != ", " == ")
      if (op == 2) return swap(s, " < ", " <= ")
      if (op == 3) return swap(s, " <= ", " < ")
      if (op == 4) return swap(s, " > ", " >= ")
      if (op == 5) return swap(s, " >= ", " > ")
      if (op == 6) return swap(s, " + ", " - ")
      if (op == 7) return swap(s, " - ", " + ")
      if (op == 8) return swap(s, " & ", " | ")
      if (op == 9) return swap(s, " | ", " & ")
      if (op == 10) return swap(s, " && ", " || ")
      if (op == 11) return swap(s, " || ", " && ")
      if (op == 12) return invert(s)
      if (op == 13) return drop_not(s)
      if (op == 14) return one_to_zero(s)
      return literal(s)
    }
    BEGIN {
      ops = 16
      # an if line is all condition; elsewhere only the right-hand side changes
      if (text ~ /^(end )?(else )?if \(/) {
        lhs = ""
        rhs = text
      } else {
        match(text, / (<=|[|&^+-]?=) /)
        lhs = substr(text, 1, RSTART + RLENGTH - 1)
        rhs = substr(text, RSTART + RLENGTH)
      }
      for (j = 0; j < ops; j++) {
        result = apply((k + j) % ops, rhs)
        if (result != "") {
          print lhs result
          exit
        }
      }
    }'
}

for class in control data; do
  want=want_$class
  want=${!want}
  while IFS=$'\t' read -r file line _ text; do
    [[ $want -gt 0 ]] || break
    grep -qxF "$file"$'\t'"$text" "$work/taken" && continue
    new=$(mutate "$text" "$count")
    [[ -n $new ]] || continue
    unit=${file#rtl/}
    unit=${unit#readout/}
    unit=${unit%%/*}
    count=$((count + 1))
    want=$((want - 1))
    printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$count" "$file" "$line" "$unit" "$class" \
      "$text" "$new" "${unit_test[$unit]}" >> "$table"
  done < <(awk -F'\t' -v c="$class" '$3 == c' "$work/pool" | shuf --random-source="$work/random" \
    | awk -F'\t' -v limits="$limits" '
        BEGIN { n = split(limits, limit, " ") }
        {
          if (n == 0) { print; next }
          for (i = 1; i <= n; i++) {
            split(limit[i], part, ":")
            if (part[1] != $1) continue
            if (part[2] == "") { print; next }
            split(part[2], range, "-")
            if ($2 + 0 >= range[1] + 0 && $2 + 0 <= range[2] + 0) { print; next }
          }
        }')
  [[ $want -eq 0 ]] || { echo "draw: only found part of the $class lines"; exit 1; }
done
echo "draw: $(($(wc -l < "$table") - 2)) rows in $table"
