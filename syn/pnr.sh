#!/usr/bin/env bash
# Lays out one unit, through its flat-port wrapper syn/wrap/sey_<unit>_wrap.sv,
# with the stock OpenROAD flow into build/pnr/<unit>/ (or SEY_PNR_DIR), and
# reports slack at the slow and fast corners, router DRC and routing. Without
# a unit it lays out every wrapper.
set -euo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)
wrappers=$(cd syn/wrap && ls ./*_wrap.sv | sed 's|^./sey_||; s|_wrap.sv$||' | xargs)
units=${*:-$wrappers}

# More than one unit, or none given for every wrapper, are laid out PNR_JOBS
# at a time, and the run fails if any layout fails or misses its targets.
if (($(wc -w <<< "$units") > 1)); then
  jobs=${PNR_JOBS:-4}
  cores=${NUM_CORES:-$(($(nproc) / jobs > 0 ? $(nproc) / jobs : 1))}
  mkdir -p build/pnr
  echo "pnr: laying out $units, $jobs at a time with $cores cores each"
  start=$SECONDS
  printf '%s\n' $units | env -u SEY_PNR_DIR NUM_CORES="$cores" xargs -P "$jobs" -I{} \
    bash -c 'bash syn/pnr.sh {} > build/pnr/{}.out 2>&1; echo "pnr: {}: $(tail -n 1 build/pnr/{}.out)"' || true
  failed=
  for each in $units; do
    sed -n '/^pnr: [0-9a-z]/p' "build/pnr/$each.out"
    tail -n 1 "build/pnr/$each.out" | grep -q '^pnr: sey_.* clean$' || failed+=" $each"
  done
  echo "pnr: all units, run time $(((SECONDS - start) / 60)) min"
  if [[ -n $failed ]]; then
    echo "pnr: failed:$failed"
    exit 1
  fi
  echo "pnr: every unit clean"
  exit 0
fi

unit=$units
design=sey_${unit}_wrap
if [[ ! -f syn/wrap/$design.sv ]]; then
  echo "pnr: no wrapper syn/wrap/$design.sv, give UNIT as one or more of: $wrappers"
  exit 1
fi
work=$root/${SEY_PNR_DIR:-build/pnr/$unit}
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" SEY_ROOT="$root"
  UNIT="$unit" NUM_CORES="${NUM_CORES:-$(nproc)}")
logs=$work/logs/ihp-sg13g2/$design/base

mkdir -p "$work"
echo "pnr: $design, log in ${work#$root/}/flow.log"
start=$SECONDS
"${flow[@]}" clean_all > "$work/flow.log" 2>&1
if ! "${flow[@]}" finish >> "$work/flow.log" 2>&1; then
  grep -E '\[ERROR|Error' "$work/flow.log" | head -n 20
  echo "pnr: $design failed"
  exit 1
fi
"${flow[@]}" RUN_SCRIPT="$root/syn/timing.tcl" RUN_LOG_NAME_STEM=timing run > "$work/timing.log" 2>&1
{
  sed -n 's/^\(timing\|routing\): /pnr: /p; s/.*ANT-0002\] Found \([0-9]*\) net violations.*/pnr: antenna violations on \1 nets/p' \
    "$work/timing.log"
  grep -h 'Total Overflow' -A8 "$logs/5_1_grt.log" | sed -n 's/^Total .* \([0-9]*\)$/pnr: global route overflow \1/p'
  grep -h 'Number of violations' "$logs/5_2_route.log" | tail -n 1 | sed 's/.*= \([0-9]*\).*/pnr: router DRC violations \1/'
  awk '{ sub(/,$/, "") } /instance__count__stdcell"/ { cells = $NF } /instance__area__stdcell"/ { area = $NF }
    /instance__count__macros"/ { macros = $NF } /instance__area__macros"/ { macro_area = $NF }
    END { printf "pnr: %d standard cells, %.0f um2, %d macros, %.0f um2\n", cells, area, macros, macro_area }' \
    "$logs/6_report.json"
  echo "pnr: run time $(((SECONDS - start) / 60)) min"
} | tee "$work/summary.txt"

# every report present, every net routed, no router DRC or antenna violation,
# no negative slack
for line in 'signal nets with more than one pin' 'antenna violations on' 'slow corner, worst setup' \
  'fast corner, worst setup' 'global route overflow' 'router DRC violations' 'standard cells'; do
  if ! grep -q "^pnr: .*$line" "$work/summary.txt"; then
    echo "pnr: no '$line' line in the reports"
    echo "pnr: $design failed"
    exit 1
  fi
done
if awk '/slack -|violations [1-9]|overflow [1-9]|^pnr: [1-9][0-9]* signal nets|on [1-9][0-9]* nets/ { bad = 1 }
  END { exit !bad }' "$work/summary.txt"; then
  echo "pnr: $design failed"
  exit 1
fi
echo "pnr: $design clean"
