#!/usr/bin/env bash
# ============================================================================
# run_l1.sh : L1 synthesis, gate-level reset and test runs at reduced size
# ============================================================================
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
lanes=${YWS_NUM_LANES:?set YWS_NUM_LANES to the reduced size}
test=${GLS_L1_TEST:-ops_each}
synth_limit=${GLS_SYNTH_LIMIT:-3600}
sim_limit=${GLS_SIM_LIMIT:-3600}
work=$root/build/gls/l1
flow_work=$work/flow
netlist=$flow_work/results/asap7/yws/l1/1_2_yosys.v
stat=$flow_work/reports/asap7/yws/l1/synth_stat.txt
cells=$flow_home/platforms/asap7/verilog/stdcell
export TMPDIR=/tmp

# The file lists name their files from the repository root
cd "$root" || exit 1

steps=0
passed=0

say() {
  echo "gls l1: $*"
}

# One PASS or FAIL line per step, with its run time
report() {
  local line=$1 start=$2 elapsed=$((SECONDS - $2))
  printf '%s (%dm%02ds)\n' "$line" $((elapsed / 60)) $((elapsed % 60))
  steps=$((steps + 1))
  [[ $line == PASS* ]] && passed=$((passed + 1))
  [[ $line == PASS* ]]
}

not_run() {
  report "FAIL $1, not run: $2" "$SECONDS" || true
}

missing_tools() {
  local tool missing=()
  for tool in "$@"; do
    command -v "$tool" > /dev/null || missing+=("$tool")
  done
  echo "${missing[*]}"
}

verdict() {
  "$root/dv/tools/regress" verdict "$@"
}

# ============================================================================
# Models
# ============================================================================

comb_models=("$cells"/asap7sc7p5t_{SIMPLE,INVBUF,AO,OA}_RVT_*.v)
seq_models=("$cells"/asap7sc7p5t_SEQ_RVT_*.v)
macro_models=("$root/dv/tb/fakeram7_256x32.sv" "$root/dv/tb/fakeregfile_64x64.sv")
models_missing=
for model in "${comb_models[@]}" "${seq_models[@]}" "${macro_models[@]}"; do
  [[ -s $model ]] || models_missing+=" ${model#"$root"/}"
done
[[ -z $models_missing ]] || say "missing models:$models_missing"

size_defines=(-DYWS_NUM_LANES="$lanes")

# ============================================================================
# Synthesis
# ============================================================================

# The flow's synthesis step with the layout configuration at the reduced
# size. The flow does not track its configuration, so every run starts afresh.
rm -rf "$work"
mkdir -p "$flow_work"
commit=$(git -C "$root" rev-parse --short HEAD 2> /dev/null) || commit=unknown
if [[ $commit != unknown && -n $(git -C "$root" status --porcelain 2> /dev/null) ]]; then
  commit="$commit with local changes"
fi
say "commit $commit"

netlist_ok=0
start=$SECONDS
missing=$(missing_tools make yosys timeout)
if [[ -n $missing ]]; then
  not_run gls_l1_synth "missing $missing"
elif [[ ! -f $flow_home/Makefile ]]; then
  not_run gls_l1_synth "no flow in $flow_home"
else
  say "synthesizing $lanes lanes from commit $commit"
  timeout "$synth_limit" make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    FLOW_VARIANT=l1 WORK_HOME="$flow_work" NUM_CORES="${NUM_CORES:-2}" \
    YWS_NUM_LANES="$lanes" synth > "$work/synth.log" 2>&1
  status=$?
  cell_count=$(grep -cE '^\s+[A-Za-z0-9]+_ASAP7_75t_R ' "$netlist" 2> /dev/null)
  ram_count=$(grep -cE '^\s+fakeram7_256x32 ' "$netlist" 2> /dev/null)
  regfile_count=$(grep -cE '^\s+fakeregfile_64x64 ' "$netlist" 2> /dev/null)
  stat_count=$(awk '$NF == "yws_l1" && $1 ~ /^[0-9]+$/ {value = $1} END {print value}' \
    "$stat" 2> /dev/null)
  if ((status == 124)); then
    reason="synthesis stopped at its limit of $synth_limit s"
  elif ((status != 0)); then
    reason="synthesis failed with status $status, see $work/synth.log"
  elif [[ ! -s $netlist ]] || ! grep -q '^module yws_l1(' "$netlist"; then
    reason="no module yws_l1 in $netlist"
  elif [[ -z $stat_count ]]; then
    reason="no cell count in $stat"
  elif ((cell_count + ram_count + regfile_count != stat_count)); then
    # Every instance line of the netlist must be counted
    reason="netlist counts $((cell_count + ram_count + regfile_count)) instances, statistics $stat_count"
  else
    reason=
    netlist_ok=1
  fi
  if ((netlist_ok)); then
    say "netlist $netlist"
    say "$cell_count cells, $ram_count fakeram7_256x32 and $regfile_count fakeregfile_64x64" \
      "macros, sha1 $(sha1sum "$netlist" | cut -c1-12)"
    report "PASS gls_l1_synth" "$start"
  else
    tail -30 "$work/synth.log"
    report "FAIL gls_l1_synth, $reason" "$start"
  fi
fi

# In Verilator the sequential cells of the netlist run on the models in
# dv/gls/cells instead of the library's, so each one needs a model there
seq_used=()
seq_missing=
if ((netlist_ok)); then
  while read -r cell; do
    if grep -q "^module $cell " "${seq_models[@]}"; then
      if [[ -s $root/dv/gls/cells/$cell.sv ]]; then
        seq_used+=("$root/dv/gls/cells/$cell.sv")
      else
        seq_missing+=" $cell"
      fi
    fi
  done < <(grep -oE '^\s+[A-Za-z0-9]+_ASAP7_75t_R ' "$netlist" | tr -d ' ' | sort -u)
  [[ ${#seq_used[@]} -gt 0 || -n $seq_missing ]] || seq_missing=" (no sequential cell found)"
fi

# ============================================================================
# Reset from unknown state, Icarus, library cell models
# ============================================================================

start=$SECONDS
missing=$(missing_tools iverilog vvp)
if ((!netlist_ok)); then
  not_run gls_l1_reset "no netlist"
elif [[ -n $missing ]]; then
  not_run gls_l1_reset "missing $missing"
elif [[ -n $models_missing ]]; then
  not_run gls_l1_reset "missing models"
else
  mkdir -p "$work/reset"
  if iverilog -g2012 -o "$work/reset/reset.vvp" -s tb_gls_l1_reset "${size_defines[@]}" \
       "$root/rtl/l1/yws_l1_pkg.sv" "${macro_models[@]}" "${comb_models[@]}" "${seq_models[@]}" \
       "$netlist" "$root/dv/gls/tb_gls_l1_reset.sv" > "$work/reset/build.log" 2>&1; then
    timeout "$sim_limit" vvp -n "$work/reset/reset.vvp" > "$work/reset/reset.log" 2>&1
    result=$(verdict "$work/reset/reset.log" gls_l1_reset $?)
    [[ $result == PASS* ]] || tail -20 "$work/reset/reset.log"
    report "$result" "$start"
  else
    tail -20 "$work/reset/build.log"
    report "FAIL gls_l1_reset build, see $work/reset/build.log" "$start"
  fi
fi

# ============================================================================
# Top-level test, RTL at the same size
# ============================================================================

# The L1 testbench's test tasks are compiled at -O0 in small pieces, as in
# the regression build
verilator_flags=(--binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique
                 -O2 -CFLAGS -O0 --output-split-cfuncs 500 -j 2 "${size_defines[@]}"
                 --top-module tb_l1)
test_args=("+TEST=$test" +SEED=1 +verilator+seed+1 +verilator+rand+reset+2)

run_test() {
  local name=$1 dir=$work/$1 start=$SECONDS
  shift
  mkdir -p "$dir"
  if ! verilator "${verilator_flags[@]}" -Mdir "$dir/obj" "$@" > "$dir/build.log" 2>&1; then
    tail -30 "$dir/build.log"
    report "FAIL $name build, see $dir/build.log" "$start"
  elif grep -E '^%Warning-(WIDTH|PINMISSING)[A-Z]*: .*tb_l1\.sv' "$dir/build.log"; then
    report "FAIL $name, port width or missing pin at the L1's ports" "$start"
  else
    timeout "$sim_limit" "$dir/obj/Vtb_l1" "${test_args[@]}" > "$dir/$test.log" 2>&1
    result=$(verdict "$dir/$test.log" "$name" $?)
    [[ $result == PASS* ]] || tail -20 "$dir/$test.log"
    report "$result" "$start"
  fi
}

if [[ -n $(missing_tools verilator) ]]; then
  not_run "rtl_${test}_l1" "missing verilator"
else
  run_test "rtl_${test}_l1" -f "$root/rtl/l1/yws_l1.f" -f "$root/rtl/l1/chk.f" \
    -f "$root/dv/l1/tb/tb.f"
fi

# ============================================================================
# Flop models, Verilator
# ============================================================================

# The library's table-based flop models lose a stage in Verilator, so the
# models that replace them are checked to shift one stage per edge
cells_ok=0
start=$SECONDS
if [[ -n $(missing_tools verilator) ]]; then
  not_run gls_l1_cells "missing verilator"
else
  mkdir -p "$work/cells"
  if verilator --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
       -Wno-lint -Wno-style --top-module tb_gls_cells -Mdir "$work/cells/obj" \
       "$root/dv/gls/tb_gls_cells.sv" "$root"/dv/gls/cells/*.sv > "$work/cells/build.log" 2>&1; then
    timeout 600 "$work/cells/obj/Vtb_gls_cells" +verilator+seed+1 +verilator+rand+reset+2 \
      > "$work/cells/cells.log" 2>&1
    result=$(verdict "$work/cells/cells.log" gls_l1_cells $?)
    [[ $result == PASS* ]] || tail -20 "$work/cells/cells.log"
    report "$result" "$start" && cells_ok=1
  else
    tail -30 "$work/cells/build.log"
    report "FAIL gls_l1_cells build, see $work/cells/build.log" "$start"
  fi
fi

# ============================================================================
# Top-level test, netlist, Verilator
# ============================================================================

# The checkers bind to RTL modules and are left out of the netlist build.
# The testbench's typed ports connect to the netlist's flat ports of the
# same widths.
if ((!netlist_ok)); then
  not_run "gls_${test}_l1" "no netlist"
elif [[ -n $(missing_tools verilator) ]]; then
  not_run "gls_${test}_l1" "missing verilator"
elif [[ -n $models_missing ]]; then
  not_run "gls_${test}_l1" "missing models"
elif [[ -n $seq_missing ]]; then
  not_run "gls_${test}_l1" "no Verilator model in dv/gls/cells for$seq_missing"
elif ((!cells_ok)); then
  not_run "gls_${test}_l1" "the flop models failed their check"
else
  # Width and missing-pin warnings stay on, because the testbench's typed
  # ports meet the netlist's flat ports and a mismatch would only be padded
  run_test "gls_${test}_l1" -Wno-SPECIFYIGN -Wno-MODDUP -Wno-lint -Wno-style \
    -Wwarn-WIDTH -Wwarn-PINMISSING \
    "$root/rtl/l1/yws_l1_pkg.sv" "${macro_models[@]}" "${comb_models[@]}" "${seq_used[@]}" \
    "$netlist" -f "$root/dv/l1/tb/tb.f"
fi

say "$passed of $steps steps passed"
((passed == steps))
