#!/usr/bin/env bash
# Synthesizes the full sey_roc_top with the stock OpenROAD flow into build/syn/
# (or SEY_SYNTH_DIR), then reports its size and checks that every triplicated
# register kept its copies.
set -euo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)
work=$root/${SEY_SYNTH_DIR:-build/syn}
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" SEY_ROOT="$root"
  UNIT= NUM_CORES="${NUM_CORES:-$(nproc)}")
reports=$work/reports/ihp-sg13g2/sey_roc_top/base
results=$work/results/ihp-sg13g2/sey_roc_top/base

mkdir -p "$work"
echo "synth: sey_roc_top, log in ${work#$root/}/flow.log"
"${flow[@]}" clean_synth > "$work/flow.log" 2>&1
if ! "${flow[@]}" synth >> "$work/flow.log" 2>&1; then
  grep -E 'ERROR|Error|error:' "$work/flow.log" | head -n 20
  echo "synth: failed"
  exit 1
fi

awk '/ cells$/ { cells = $1 } /sg13g2_buf_1$/ { buffers = $1 } /RM_IHPSG13/ { macros += $1 }
  /sg13g2_(s)?df/ { flops += $1 } /Chip area/ { area = $NF }
  END { printf "synth: %d cells (%d flops, %d SRAM macros, %d sg13g2_buf_1), area %.0f um2\n",
    cells, flops, macros, buffers, area }' "$reports/synth_stat.txt" | tee "$work/summary.txt"
# the copies in the netlist against the elaborated design; cells without a
# definition keep their port names, which is all the check needs
yosys -q -l "$work/tmr.log" \
  -p "read_rtlil $results/1_1_yosys_canonicalize.rtlil; hierarchy -top sey_roc_top; flatten" \
  -p "delete t:*; opt_clean -purge; write_json $work/elaborated.json; design -reset" \
  -p "read_verilog $results/1_2_yosys.v; hierarchy -top sey_roc_top; write_json $work/netlist.json" > /dev/null
python3 syn/tmr_check.py "$work/netlist.json" "$work/elaborated.json" | tee -a "$work/summary.txt"

"${flow[@]}" RUN_SCRIPT="$root/syn/timing.tcl" RUN_LOG_NAME_STEM=timing run > "$work/timing.log" 2>&1
sed -n 's/^timing: /synth: before placement, /p' "$work/timing.log" | tee -a "$work/summary.txt"
