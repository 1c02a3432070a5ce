#!/usr/bin/env bash
# ============================================================================
# pnr.sh : reduced-size ASAP7 layout of one unit and its report
# ============================================================================
set -euo pipefail

# The whole script is read before it runs, so a long layout run is not
# disturbed by an edit to this file
main() {

usage() {
  echo "usage: syn/pnr.sh single|dual|l1 UNIT [run|report|synth|floorplan]" >&2
  exit 2
}

variant=${1:-}
unit=${2:-}
mode=${3:-run}
[[ $variant == single || $variant == dual || $variant == l1 ]] || usage
[[ -n $unit ]] || usage
[[ $mode == run || $mode == report || $mode == synth || $mode == floorplan ]] || usage

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}

# The L1 has a lane count of its own and no warp count
if [[ $variant == l1 ]]; then
  warps=
  lanes=${YWS_L1_NUM_LANES:?set YWS_L1_NUM_LANES to the L1 layout size}
  top=yws_l1_$unit
  size="$lanes lanes"
else
  warps=${YWS_NUM_WARPS:?set YWS_NUM_WARPS to the layout size}
  lanes=${YWS_NUM_LANES:?set YWS_NUM_LANES to the layout size}
  top=yws_$unit
  size="$warps warps, $lanes lanes"
fi
pnr_home=${PNR_HOME:-$root/build/pnr}
work=$pnr_home/units/$variant/$unit
export TMPDIR=/tmp

# A unit that stops early still leaves a result line for the summary, and
# never the line of an earlier run
if [[ $mode == synth || $mode == floorplan ]]; then
  result_file=$work/early_result
else
  result_file=$work/result
fi
rm -f "$work/result" "$work/early_result"
fail() {
  echo "pnr $variant $unit: $*" >&2
  if [[ -n $result_file ]]; then
    printf '%-22s  FAIL %s\n' "$variant $top" "$*" > "$result_file"
  fi
  exit 1
}

# ============================================================================
# Tools
# ============================================================================

for tool in make yosys openroad python3; do
  command -v "$tool" > /dev/null || fail "missing tool $tool"
done
[[ -f $flow_home/Makefile ]] || fail "no flow in $flow_home"

flow=(make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
      FLOW_VARIANT="$variant" NUM_CORES="${NUM_CORES:-2}"
      YWS_NUM_WARPS="$warps" YWS_NUM_LANES="$lanes")

flow+=(YWS_UNIT="$unit" WORK_HOME="$work")
design=$("${flow[@]}" -s print-DESIGN_NAME 2> /dev/null | sed -n 's/^DESIGN_NAME: //p') || true
[[ -n $design ]] || fail "unknown unit $unit"
results=$work/results/asap7/yws/$variant
reports=$work/reports/asap7/yws/$variant
logs=$work/logs/asap7/yws/$variant

# An L1 unit laid out with fewer sets or a shallower FIFO says so in its size
if [[ $variant == l1 ]]; then
  reduced=$("${flow[@]}" -s print-YWS_L1_SIZE | sed -n 's/^YWS_L1_SIZE: //p')
  [[ -z $reduced ]] || size="$size, $reduced"
fi

# ============================================================================
# Flow
# ============================================================================

# The flow does not track its configuration, so every run starts afresh
if [[ $mode != report ]]; then
  rm -rf "$work"
fi
mkdir -p "$work"

# A layout is judged again only at the size it was laid out at
if [[ $mode == report ]]; then
  [[ -s $work/size ]] || fail "no size recorded in $work/size"
  [[ $(< "$work/size") == "$size" ]] || fail "laid out at $(< "$work/size"), not at $size"
else
  echo "$size" > "$work/size"
fi

# ============================================================================
# Synthesis or floorplan only
# ============================================================================

# These modes stop the flow after its synthesis or floorplan step and write
# their figures to early_result, never to result, so a summary of the layout
# results still fails for a unit that was not laid out.
if [[ $mode == synth || $mode == floorplan ]]; then
  result_file=$work/early_result
  echo "pnr $variant $unit: $size, $mode only, log in $work/flow.log"
  start=$SECONDS
  status=0
  "${flow[@]}" "$mode" > "$work/flow.log" 2>&1 || status=$?
  echo "$((SECONDS - start))" > "$work/wall_seconds"
  if ((status != 0)); then
    tail -40 "$work/flow.log"
    fail "flow $mode step failed, see $work/flow.log"
  fi
  early_args=(--variant "$variant" --top "$top" --design "$design" --size "$size" --mode "$mode"
              --synth-stat "$reports/synth_stat.txt" --wall "$work/wall_seconds"
              --result "$result_file")
  if [[ $mode == floorplan ]]; then
    [[ -s $results/2_floorplan.odb ]] || fail "missing $results/2_floorplan.odb"
    cat > "$work/floorplan.tcl" << EOF
read_db $results/2_floorplan.odb
set block [ord::get_db_block]
set die [\$block getDieArea]
puts "== floorplan"
puts "die [ord::dbu_to_microns [\$die dx]] [ord::dbu_to_microns [\$die dy]]"
report_design_area
set macros 0
set unplaced 0
foreach inst [\$block getInsts] {
  if { [[\$inst getMaster] isBlock] } {
    incr macros
    if { ![\$inst isPlaced] } { incr unplaced }
  }
}
puts "macros \$macros"
puts "unplaced \$unplaced"
puts "== end"
EOF
    openroad -no_splash -no_init -exit "$work/floorplan.tcl" > "$work/floorplan.log" 2>&1 \
      || fail "floorplan check failed, see $work/floorplan.log"
    early_args+=(--floorplan "$work/floorplan.log")
  fi
  python3 "$root/syn/pnr_report.py" early "${early_args[@]}"
  exit $?
fi

if [[ $mode == run ]]; then
  echo "pnr $variant $unit: $size, log in $work/flow.log"
  start=$SECONDS
  status=0
  "${flow[@]}" > "$work/flow.log" 2>&1 || status=$?
  echo "$((SECONDS - start))" > "$work/wall_seconds"
  if ((status != 0)); then
    tail -40 "$work/flow.log"
    fail "flow failed, see $work/flow.log"
  fi
fi

# ============================================================================
# Final timing and checks
# ============================================================================

for file in "$results/6_final.odb" "$results/6_final.sdc" "$results/6_final.spef" \
            "$results/1_2_yosys.v" "$reports/synth_stat.txt" "$logs/5_2_route.log" \
            "$work/wall_seconds"; do
  [[ -s $file ]] || fail "missing $file"
done

# A unit times every path, its rst_n input included, so its final
# constraints must carry no exception
if grep -nE "^(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing|set_clock_groups|set_case_analysis|set_clock_sense)" \
     "$results/6_final.sdc"; then
  fail "timing exception in $results/6_final.sdc"
fi

# The port budget must have reached the final constraints. A unit with flops
# takes every port delay from its reference pin, a unit without keeps clk_io.
budget_line=$(grep -hE "^pre_cts: (port delays from|no clocked cells)" "$logs/4_1_cts.log" | tail -n 1 || true)
[[ -n $budget_line ]] || fail "no port budget line in $logs/4_1_cts.log"
if [[ $budget_line == "pre_cts: port delays from"* ]]; then
  grep -qE "^set_(input|output)_delay .*-reference_pin" "$results/6_final.sdc" \
    || fail "no port delay from the reference pin in $results/6_final.sdc"
  if grep -qE "^set_(input|output)_delay .*clk_io" "$results/6_final.sdc"; then
    fail "port delays still on clk_io in $results/6_final.sdc"
  fi
fi
echo "$budget_line" > "$work/io_budget"

wc_libs=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
bc_libs=$("${flow[@]}" -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
[[ -n $wc_libs && -n $bc_libs ]] || fail "no corner libraries from the flow"

sta_tcl=$work/final_sta.tcl
sta_log=$work/final_sta.log
paths=$work/final_paths.rpt
cat > "$sta_tcl" << EOF
define_corners WC BC
foreach lib {$wc_libs} { read_liberty -corner WC \$lib }
foreach lib {$bc_libs} { read_liberty -corner BC \$lib }
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]
report_units

puts "== area"
report_design_area

# Filler, tap and decap cells are left out of the count
set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [\$inst getMaster]
  if { [string match "FILLER*" [\$master getName]] || [string match "TAPCELL*" [\$master getName]]
       || [string match "DECAP*" [\$master getName]] } {
    continue
  }
  incr cells
  if { [\$master isBlock] } { incr macros }
}
puts "== cells"
puts "cells \$cells"
puts "macros \$macros"

# A signal net with two or more connections and no wire is unrouted
puts "== routing"
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [\$net isSpecial] || [\$net getSigType] in {POWER GROUND} } { continue }
  set terms [expr { [llength [\$net getITerms]] + [llength [\$net getBTerms]] }]
  if { \$terms >= 2 && [\$net getWire] eq "NULL" } {
    incr unrouted
    if { \$unrouted <= 10 } { puts "unrouted net [\$net getName]" }
  }
}
puts "unrouted \$unrouted"

puts "== unconstrained"
check_setup -verbose -unconstrained_endpoints -no_clock -loops

puts "== ports"
foreach port [get_ports *] {
  puts "port [get_full_name \$port] [get_property \$port direction]"
}

foreach corner {WC BC} {
  foreach delay {max min} {
    puts "== \$delay \$corner"
    report_checks -path_delay \$delay -scenes \$corner -format slack_only -digits 3
  }
}
puts "== tns"
report_tns -max -digits 3
report_tns -min -digits 3

foreach corner {WC BC} {
  puts "== setup \$corner paths"
  report_checks -path_delay max -scenes \$corner -format end -group_path_count 10 -digits 3
  puts "== hold \$corner paths"
  report_checks -path_delay min -scenes \$corner -format end -group_path_count 10 -digits 3
}
report_checks -path_delay max -scenes WC -group_path_count 5 -fields {fanout} > $paths
report_checks -path_delay min -scenes BC -group_path_count 5 >> $paths
report_checks -path_delay min -scenes WC -group_path_count 5 >> $paths
report_checks -path_delay max -scenes BC -group_path_count 5 >> $paths
puts "== end"
EOF

openroad -no_splash -no_init -exit "$sta_tcl" > "$sta_log" 2>&1 || fail "final timing failed, see $sta_log"
if grep -E "^\[ERROR|^Error" "$sta_log"; then
  fail "errors in $sta_log"
fi

# ============================================================================
# Report
# ============================================================================

python3 "$root/syn/pnr_report.py" \
  --variant "$variant" --top "$top" --design "$design" --size "$size" \
  --sta "$sta_log" --sdc "$results/6_final.sdc" --synth-stat "$reports/synth_stat.txt" \
  --route-log "$logs/5_2_route.log" --logs "$logs" --wall "$work/wall_seconds" \
  --paths "$paths" --details "$work/report.txt" --result "$work/result"
}

main "$@"
