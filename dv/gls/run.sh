#!/usr/bin/env bash
# ============================================================================
# run.sh : gate-level reset and smoke runs of the layout netlist
# ============================================================================
set -euo pipefail

variant=${1:-}
if [[ $variant != single && $variant != dual ]]; then
  echo "usage: dv/gls/run.sh single|dual" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
warps=${YWS_NUM_WARPS:?set YWS_NUM_WARPS to the layout size}
lanes=${YWS_NUM_LANES:?set YWS_NUM_LANES to the layout size}
pnr_work=${PNR_WORK:-$root/build/pnr/$variant}
netlist=${GLS_NETLIST:-$pnr_work/results/asap7/yws/$variant/1_2_yosys.v}
work=$root/build/gls/$variant
cells=$flow_home/platforms/asap7/verilog/stdcell

fail() {
  echo "gls $variant: $*" >&2
  exit 1
}

case $variant in
  single) sched=1 params=(-GNUM_SCHED=1 -GNUM_BANKS=4 -GBANK_ROWS=512 -GNUM_CU=8) ;;
  dual)   sched=2 params=(-GNUM_SCHED=2 -GNUM_BANKS=8 -GBANK_ROWS=256 -GNUM_CU=16) ;;
esac

for tool in iverilog vvp verilator; do
  command -v "$tool" > /dev/null || fail "missing tool $tool"
done
[[ -s $netlist ]] || fail "missing netlist $netlist, run make pnr first"
grep -q "^module yws_$variant" "$netlist" || fail "no module yws_$variant in $netlist"

# The layout size is written into the identification registers, so the
# netlist must have been built at the size given here
size_defines=(-DYWS_NUM_WARPS="$warps" -DYWS_NUM_LANES="$lanes")
cell_models=("$cells"/asap7sc7p5t_{SIMPLE,INVBUF,AO,OA,SEQ}_RVT_*.v)
for model in "${cell_models[@]}"; do
  [[ -s $model ]] || fail "missing cell model $model"
done
cd "$root"
mkdir -p "$work"
echo "gls $variant: $warps warps, $lanes lanes, netlist $netlist"

# ============================================================================
# Reset from unknown state, Icarus
# ============================================================================

iverilog -g2012 -o "$work/reset.vvp" -s tb_gls_reset \
  "${size_defines[@]}" -DYWS_GLS_SCHED="$sched" -DYWS_GLS_TOP="yws_$variant" \
  "$root/rtl/yws_pkg.sv" "$root/dv/tb/fakeram7_256x32.sv" "${cell_models[@]}" \
  "$netlist" "$root/dv/gls/tb_gls_reset.sv" \
  > "$work/reset_build.log" 2>&1 || { tail -20 "$work/reset_build.log"; fail "Icarus build failed"; }
vvp -n "$work/reset.vvp" > "$work/reset.log" 2>&1 || true
result=$("$root/dv/tools/regress" verdict "$work/reset.log" "gls_reset_$variant")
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
  timeout 1800 "$dir/obj/Vtb_top" "${smoke_args[@]}" > "$dir/smoke.log" 2>&1 || true
  result=$("$root/dv/tools/regress" verdict "$dir/smoke.log" "$name")
  echo "$result"
  [[ $result == PASS* ]] || { tail -20 "$dir/smoke.log"; fail "$name failed, see $dir/smoke.log"; }
}

run_smoke "rtl_smoke_$variant" -f "$root/rtl/yws.f" -f "$root/rtl/chk.f" -f "$root/dv/tb/tb.f"

# ============================================================================
# Smoke test, netlist
# ============================================================================

# Checkers bind to RTL modules, so they are not part of the netlist build
run_smoke "gls_smoke_$variant" -DYWS_GLS_TOP="yws_$variant" \
  -Wno-SPECIFYIGN -Wno-MODDUP -Wno-lint -Wno-style \
  "$root/rtl/yws_pkg.sv" "$root/dv/tb/fakeram7_256x32.sv" "${cell_models[@]}" "$netlist" \
  "$root/dv/gls/yws_top_netlist.sv" -f "$root/dv/tb/tb.f"
