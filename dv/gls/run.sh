#!/usr/bin/env bash
# ============================================================================
# run.sh : synthesis, gate-level reset and smoke runs at reduced size
# ============================================================================
set -euo pipefail

variant=${1:-}
if [[ $variant != single && $variant != dual ]]; then
  echo "usage: dv/gls/run.sh single|dual" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
warps=${YWS_NUM_WARPS:?set YWS_NUM_WARPS to the reduced size}
lanes=${YWS_NUM_LANES:?set YWS_NUM_LANES to the reduced size}
work=$root/build/gls/$variant
flow_work=$work/flow
netlist=$flow_work/results/asap7/yws/$variant/1_2_yosys.v
cells=$flow_home/platforms/asap7/verilog/stdcell
export TMPDIR=/tmp

fail() {
  echo "gls $variant: $*" >&2
  exit 1
}

case $variant in
  single) sched=1 params=(-GNUM_SCHED=1 -GNUM_BANKS=4 -GBANK_ROWS=512 -GNUM_CU=8) ;;
  dual)   sched=2 params=(-GNUM_SCHED=2 -GNUM_BANKS=8 -GBANK_ROWS=256 -GNUM_CU=16) ;;
esac

# ============================================================================
# Tools and models
# ============================================================================

for tool in make yosys iverilog vvp verilator git; do
  command -v "$tool" > /dev/null || fail "missing tool $tool"
done
[[ -f $flow_home/Makefile ]] || fail "no flow in $flow_home"

comb_models=("$cells"/asap7sc7p5t_{SIMPLE,INVBUF,AO,OA}_RVT_*.v)
seq_models=("$cells"/asap7sc7p5t_SEQ_RVT_*.v)
for model in "${comb_models[@]}" "${seq_models[@]}"; do
  [[ -s $model ]] || fail "missing cell model $model"
done

# ============================================================================
# Synthesis
# ============================================================================

# The flow's synthesis step, with the layout configuration, at the reduced
# size. The flow does not track its configuration, so every run starts afresh.
flow=(make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
      FLOW_VARIANT="$variant" WORK_HOME="$flow_work" NUM_CORES="${NUM_CORES:-2}"
      YWS_NUM_WARPS="$warps" YWS_NUM_LANES="$lanes")

rm -rf "$work"
mkdir -p "$flow_work"
commit=$(git -C "$root" rev-parse --short HEAD 2> /dev/null) || commit=unknown
if [[ $commit != unknown && -n $(git -C "$root" status --porcelain 2> /dev/null) ]]; then
  commit="$commit with local changes"
fi
echo "gls $variant: synthesizing $warps warps, $lanes lanes from commit $commit"
start=$SECONDS
"${flow[@]}" synth > "$work/synth.log" 2>&1 \
  || { tail -30 "$work/synth.log"; fail "synthesis failed, see $work/synth.log"; }

[[ -s $netlist ]] || fail "synthesis left no netlist $netlist"
grep -q "^module yws_$variant(" "$netlist" || fail "no module yws_$variant in $netlist"
cell_count=$(grep -cE '^\s+[A-Za-z0-9]+_ASAP7_75t_R ' "$netlist" || true)
macro_count=$(grep -cE '^\s+fakeram7_256x32 ' "$netlist" || true)
stat=$flow_work/reports/asap7/yws/$variant/synth_stat.txt
stat_count=$(awk -v top="yws_$variant" '$NF == top && $1 ~ /^[0-9]+$/ {value = $1} END {print value}' \
  "$stat" 2> /dev/null || true)
[[ -n $stat_count ]] || fail "no cell count in $stat"

# Every instance line of the netlist must be counted
((cell_count + macro_count == stat_count)) \
  || fail "netlist counts $((cell_count + macro_count)) instances, statistics $stat_count"
((macro_count > 0)) || fail "no fakeram7_256x32 macro in $netlist"
echo "gls $variant: netlist $netlist"
echo "gls $variant: $cell_count cells, $macro_count fakeram7_256x32 macros," \
  "sha1 $(sha1sum "$netlist" | cut -c1-12)"
echo "gls $variant: synthesis $(( (SECONDS - start + 30) / 60 )) min"

# In Verilator the sequential cells of the netlist run on the models in
# dv/gls/cells instead of the library's, so each one needs a model there
seq_used=()
while read -r cell; do
  if grep -q "^module $cell " "${seq_models[@]}"; then
    [[ -s $root/dv/gls/cells/$cell.sv ]] || fail "no Verilator model dv/gls/cells/$cell.sv"
    seq_used+=("$root/dv/gls/cells/$cell.sv")
  fi
done < <(grep -oE '^\s+[A-Za-z0-9]+_ASAP7_75t_R ' "$netlist" | tr -d ' ' | sort -u)
[[ ${#seq_used[@]} -gt 0 ]] || fail "no sequential cell found in $netlist"

# The reduced size is written into the identification registers
size_defines=(-DYWS_NUM_WARPS="$warps" -DYWS_NUM_LANES="$lanes")

# ============================================================================
# Reset from unknown state, Icarus, library cell models
# ============================================================================

iverilog -g2012 -o "$work/reset.vvp" -s tb_gls_reset \
  "${size_defines[@]}" -DYWS_GLS_SCHED="$sched" -DYWS_GLS_TOP="yws_$variant" \
  "$root/rtl/yws_pkg.sv" "$root/dv/tb/fakeram7_256x32.sv" "${comb_models[@]}" "${seq_models[@]}" \
  "$netlist" "$root/dv/gls/tb_gls_reset.sv" \
  > "$work/reset_build.log" 2>&1 || { tail -20 "$work/reset_build.log"; fail "Icarus build failed"; }
status=0
timeout 1800 vvp -n "$work/reset.vvp" > "$work/reset.log" 2>&1 || status=$?
result=$("$root/dv/tools/regress" verdict "$work/reset.log" "gls_reset_$variant" "$status")
echo "$result"
[[ $result == PASS* ]] || { tail -20 "$work/reset.log"; fail "reset check failed, see $work/reset.log"; }

# ============================================================================
# Smoke test, RTL at the same size
# ============================================================================

verilator_flags=(--binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique
                 -O2 -CFLAGS -O1 -j 2 "${params[@]}" "${size_defines[@]}" --top-module tb_top)
smoke_args=(+TEST=smoke +SEED=1 +verilator+seed+1 +verilator+rand+reset+2)

run_smoke() {
  local name=$1 dir=$work/$1; shift
  mkdir -p "$dir"
  verilator "${verilator_flags[@]}" -Mdir "$dir/obj" "$@" > "$dir/build.log" 2>&1 \
    || { tail -30 "$dir/build.log"; fail "$name build failed, see $dir/build.log"; }
  if [[ $name == gls_* ]] \
     && grep -E '^%Warning-(WIDTH|PINMISSING)[A-Z]*: .*yws_top_netlist\.sv' "$dir/build.log"; then
    fail "$name: port width or missing pin between the shell and the netlist"
  fi
  local status=0
  timeout 1800 "$dir/obj/Vtb_top" "${smoke_args[@]}" > "$dir/smoke.log" 2>&1 || status=$?
  result=$("$root/dv/tools/regress" verdict "$dir/smoke.log" "$name" "$status")
  echo "$result"
  [[ $result == PASS* ]] || { tail -20 "$dir/smoke.log"; fail "$name failed, see $dir/smoke.log"; }
}

run_smoke "rtl_smoke_$variant" -f "$root/rtl/yws.f" -f "$root/rtl/chk.f" -f "$root/dv/tb/tb.f"

# ============================================================================
# Flop models, Verilator
# ============================================================================

# The library's table-based flop models lose a stage in Verilator, so the
# models that replace them are checked to shift one stage per edge
cells_dir=$work/cells
mkdir -p "$cells_dir"
verilator --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
  -Wno-lint -Wno-style --top-module tb_gls_cells -Mdir "$cells_dir/obj" \
  "$root/dv/gls/tb_gls_cells.sv" "$root"/dv/gls/cells/*.sv > "$cells_dir/build.log" 2>&1 \
  || { tail -30 "$cells_dir/build.log"; fail "flop model check build failed"; }
status=0
timeout 600 "$cells_dir/obj/Vtb_gls_cells" +verilator+seed+1 +verilator+rand+reset+2 \
  > "$cells_dir/cells.log" 2>&1 || status=$?
result=$("$root/dv/tools/regress" verdict "$cells_dir/cells.log" "gls_cells" "$status")
echo "$result"
[[ $result == PASS* ]] || { tail -20 "$cells_dir/cells.log"; fail "flop model check failed"; }

# ============================================================================
# Smoke test, netlist, Verilator
# ============================================================================

# Checkers bind to RTL modules, so they are not part of the netlist build.
# Width and missing-pin warnings stay on, because the shell's typed ports
# meet the netlist's flat ports and a mismatch would only be padded.
run_smoke "gls_smoke_$variant" -DYWS_GLS_TOP="yws_$variant" \
  -Wno-SPECIFYIGN -Wno-MODDUP -Wno-lint -Wno-style -Wwarn-WIDTH -Wwarn-PINMISSING \
  "$root/rtl/yws_pkg.sv" "$root/dv/tb/fakeram7_256x32.sv" "${comb_models[@]}" "${seq_used[@]}" \
  "$netlist" "$root/dv/gls/yws_top_netlist.sv" -f "$root/dv/tb/tb.f"
