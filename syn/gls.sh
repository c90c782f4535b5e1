#!/usr/bin/env bash
# usage: syn/gls.sh [reset|smoke|all]
set -euo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)
what=${1:-all}
synth=${SEY_SYNTH_DIR:-build/syn}
netlist=${SEY_GLS_NETLIST:-$synth/results/ihp-sg13g2/sey_roc_top/base/1_2_yosys.v}
work=$root/${SEY_GLS_DIR:-build/gls}
jobs=${SEY_GLS_JOBS:-2}
seed=${SEY_GLS_SEED:-1}
reset_timeout=${SEY_GLS_RESET_TIMEOUT:-3600}
smoke_timeout=${SEY_GLS_SMOKE_TIMEOUT:-14400}
libs=$PDK_ROOT/ihp-sg13g2/libs.ref
macros=(RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_256x32_c2_bm_bist RM_IHPSG13_1P_256x48_c2_bm_bist
  RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_1P_1024x64_c2_bm_bist
  RM_IHPSG13_2P_512x32_c2_bm_bist RM_IHPSG13_2P_512x16_c2_bm_bist)
macro_models=("${macros[@]/#/$libs/sg13g2_sram/verilog/}")
macro_models=("${macro_models[@]/%/.v}")
macro_libs=("${macros[@]/#/$libs/sg13g2_sram/lib/}")
macro_libs=("${macro_libs[@]/%/_typ_1p20V_25C.lib}")

case $what in
  reset | smoke | all) ;;
  *)
    echo "usage: syn/gls.sh [reset|smoke|all]"
    exit 1
    ;;
esac
if [[ ! -f $netlist ]]; then
  echo "gls: no netlist at $netlist, run make synth or set SEY_GLS_NETLIST"
  exit 1
fi

# the netlist is copied so that a later synthesis run cannot change it under a simulation
mkdir -p "$work"
cp "$netlist" "$work/netlist.v"
echo "gls: netlist $netlist, $(grep -c '^ *sg13g2_\|^ *RM_IHPSG13' "$work/netlist.v") cells"

# prints the summary line of a log and fails unless it reports no failure
judge() {
  local name=$1 log=$2 status=$3 seconds=$4 summary
  summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1 || true)
  echo "gls: $name: ${summary:-no summary line}, exit $status, ${seconds} s, log in ${log#$root/}"
  [[ $status -eq 0 && -n $summary && $summary =~ ^[1-9][0-9]*\ passed,\ 0\ failed ]]
}

run_reset() {
  local dir=$work/reset start status=0
  mkdir -p "$dir"

  # the same testbench on the RTL gives the reference trace of the outputs; the
  # checkers stay out, as they do of the netlist
  start=$SECONDS
  if ! verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
    --x-assign unique -Irtl/pkg -f rtl/sey_roc_top.f dv/models/*.sv \
    dv/gls/tb_gls_reset.sv --top-module tb_gls_reset --Mdir "$dir/rtl" -o sim --build-jobs "$jobs" \
    > "$dir/rtl_build.log" 2>&1; then
    grep -E '^%Error|error:' "$dir/rtl_build.log" | head -n 30
    echo "gls: reset: Verilator build of the RTL failed, see ${dir#$root/}/rtl_build.log"
    return 1
  fi
  (cd "$dir" && timeout "$reset_timeout" rtl/sim +trace=rtl_trace.txt +verilator+seed+"$seed" \
    +verilator+rand+reset+2 ${SEY_GLS_RESET_ARGS:-}) > "$dir/rtl_run.log" 2>&1 || status=$?
  judge "reset on the RTL" "$dir/rtl_run.log" "$status" $((SECONDS - start)) || return 1

  # The RTL as Yosys elaborates it, unmapped, in Icarus: a trace that differs from the Verilator
  # one points at the testbench or the simulators, not at synthesis.
  if ! yosys -q -l "$dir/elab.log" \
    -p "read_liberty -lib ${macro_libs[*]}" \
    -p "read_slang --top sey_roc_top --no-implicit-memories --ignore-assertions -f rtl/sey_roc_top.f" \
    -p "hierarchy -top sey_roc_top; proc; flatten; bwmuxmap; bmuxmap; demuxmap; opt_clean" \
    -p "write_verilog -noattr $dir/elab.v" > /dev/null; then
    echo "gls: reset: Yosys elaboration of the RTL failed, see ${dir#$root/}/elab.log"
    return 1
  fi
  icarus_trace "$dir" elab "the elaborated RTL" "$dir/elab.v" || return 1

  icarus_trace "$dir" netlist "the netlist" "$work/netlist.v" \
    "$libs/sg13g2_stdcell/verilog/sg13g2_stdcell.v" "$libs/sg13g2_stdcell/verilog/sg13g2_udp.v"
}

# builds the reset testbench in Icarus around the given design files, runs it and compares its
# trace with the RTL's
icarus_trace() {
  local dir=$1 name=$2 what=$3 start=$SECONDS status=0
  shift 3

  # Icarus warns about the edge-sensitive ifnone paths of the PDK cell models and ignores them
  if ! iverilog -g2012 -DFUNCTIONAL -s tb_gls_reset -o "$dir/$name.vvp" \
    rtl/pkg/sey_pkg.sv dv/gls/tb_gls_reset.sv "$@" \
    "$libs/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v" \
    "$libs/sg13g2_sram/verilog/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v" \
    "${macro_models[@]}" > "$dir/${name}_build.log" 2>&1; then
    grep -v 'ifnone with an edge-sensitive path' "$dir/${name}_build.log" | head -n 30
    echo "gls: reset: Icarus build of $what failed, see ${dir#$root/}/${name}_build.log"
    return 1
  fi
  echo "gls: reset: Icarus build of $what in $((SECONDS - start)) s"
  start=$SECONDS
  (cd "$dir" && timeout "$reset_timeout" vvp -n "$name.vvp" +trace="${name}_trace.txt" ${SEY_GLS_RESET_ARGS:-}) \
    > "$dir/${name}_run.log" 2>&1 || status=$?
  grep '^\[gls\]' "$dir/${name}_run.log"
  judge "reset on $what" "$dir/${name}_run.log" "$status" $((SECONDS - start)) || return 1

  if ! cmp -s "$dir/rtl_trace.txt" "$dir/${name}_trace.txt"; then
    diff "$dir/rtl_trace.txt" "$dir/${name}_trace.txt" | head -n 10
    echo "gls: reset: trigger frames or stream words of $what differ from the RTL in Verilator"
    return 1
  fi
  echo "gls: reset: $(wc -l < "$dir/${name}_trace.txt") trigger frames and stream words of $what equal to the RTL"
}

run_smoke() {
  local dir=$work/top start status=0
  if [[ -z ${GLS_TB:-} || -z ${GLS_CSOURCES:-} ]]; then
    echo "gls: smoke: GLS_TB and GLS_CSOURCES are not set, run it through make gls"
    return 1
  fi
  mkdir -p "$dir/smoke"
  start=$SECONDS

  # Verilator ignores the timing checks that drive the delayed clock and data
  # nets of the PDK's flop models, so those flops would never switch. The
  # netlist is flattened into the Liberty functions of its cells instead, which
  # Verilator also builds far faster than 300,000 cell instances.
  yosys -q -l "$dir/flatten.log" \
    -p "read_liberty -ignore_miss_func -ignore_miss_data_latch $libs/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib" \
    -p "read_liberty -lib ${macro_libs[*]}" \
    -p "read_verilog $work/netlist.v; hierarchy -top sey_roc_top; flatten -noscopeinfo; opt_clean -purge" \
    -p "write_verilog -noattr $dir/netlist_flat.v" > /dev/null
  echo "gls: smoke: netlist flattened in $((SECONDS - start)) s"

  # shellcheck disable=SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O3 --threads 1 \
    --timescale 1ps/1ps --x-initial unique --x-assign unique -DSEY_GLS -Irtl/pkg -Idv/top dv/top/tb_top.vlt \
    rtl/pkg/sey_pkg.sv "$dir/netlist_flat.v" dv/models/*.sv $GLS_TB \
    $(for file in $GLS_CSOURCES; do echo "$root/$file"; done) \
    -CFLAGS "-I$root/sw -I$root/dv/model" -LDFLAGS -lz --top-module tb_top \
    --output-split 3000 --output-split-cfuncs 3000 -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" \
    --Mdir "$dir/obj" -o sim --build-jobs "$jobs" > "$dir/build.log" 2>&1; then
    grep -E '^%Error|error:' "$dir/build.log" | head -n 30
    echo "gls: smoke: Verilator build failed, see ${dir#$root/}/build.log"
    return 1
  fi
  echo "gls: smoke: flattened and built in $((SECONDS - start)) s"
  start=$SECONDS
  (cd "$dir/smoke" && SEY_ROOT=$root timeout "$smoke_timeout" ../obj/sim +test=smoke +seed="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2) > "$dir/smoke/run.log" 2>&1 || status=$?
  judge smoke "$dir/smoke/run.log" "$status" $((SECONDS - start))
}

result=0
if [[ $what == reset || $what == all ]]; then
  run_reset || result=1
fi
if [[ $what == smoke || $what == all ]]; then
  run_smoke || result=1
fi
exit $result
