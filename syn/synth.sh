#!/usr/bin/env bash
# ============================================================================
# synth.sh : ASAP7 synthesis and two-corner timing of one variant
# ============================================================================
set -euo pipefail

variant=${1:-}
if [[ $variant != single && $variant != dual && $variant != l1 ]]; then
  echo "usage: syn/synth.sh single|dual|l1" >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/.." && pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
work=$root/build/syn/$variant
export TMPDIR=/tmp

fail() {
  echo "synth $variant: $*" >&2
  exit 1
}

# ============================================================================
# Tools
# ============================================================================

for tool in make yosys sta; do
  command -v "$tool" > /dev/null || fail "missing tool $tool"
done
[[ -f $flow_home/Makefile ]] || fail "no flow in $flow_home"

flow=(make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
      FLOW_VARIANT="$variant" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-3}")

# ============================================================================
# Synthesis
# ============================================================================

mkdir -p "$work"
if ! "${flow[@]}" synth > "$work/flow.log" 2>&1; then
  tail -40 "$work/flow.log"
  fail "flow synthesis failed, see $work/flow.log"
fi

results=$work/results/asap7/yws/$variant
reports=$work/reports/asap7/yws/$variant
logs=$work/logs/asap7/yws/$variant
netlist=$results/1_2_yosys.v
stat=$reports/synth_stat.txt

for file in "$netlist" "$stat" "$reports/synth_check.txt" \
            "$logs/1_1_yosys_canonicalize.log" "$logs/1_2_yosys.log"; do
  [[ -s $file ]] || fail "missing $file"
done

# ============================================================================
# Synthesis summary
# ============================================================================

area=$(awk '/Chip area for (top )?module/ {value = $NF} END {print value}' "$stat")
# The hierarchy summary gives the count of the whole top, submodules included
cells=$(awk -v top="yws_$variant" '$NF == top && $1 ~ /^[0-9]+$/ {value = $1} END {print value}' "$stat")
macros=$(awk '$NF == "fakeram7_256x32" {value = $1} END {print value + 0}' "$stat")
regfiles=$(awk '$NF == "fakeregfile_64x64" {value = $1} END {print value + 0}' "$stat")
[[ -n $area && -n $cells ]] || fail "no area or cell count in $stat"

echo "== yws_$variant synthesis"
printf '%-24s %s\n' "cells" "$cells" "area (um2)" "$area" "fakeram7_256x32 macros" "$macros" \
  "fakeregfile_64x64 tiles" "$regfiles"
grep -h "Elapsed time" "$logs"/1_*.log | sed 's/^/run: /'

# Latches and loops only warn in the flow, so they are listed here
echo "== latch and loop warnings"
grep -hiE "latch inferred|found logic loop|combinational loop" \
  "$logs/1_1_yosys_canonicalize.log" "$logs/1_2_yosys.log" "$reports/synth_check.txt" \
  | sort | uniq -c | head -20 || echo "none"
latch_cells=$(awk '$NF ~ /^D[HL]Lx[0-9]_ASAP7/ {count += $1} END {print count + 0}' "$stat")
echo "latch cells: $latch_cells"

# ============================================================================
# Timing
# ============================================================================

wc_libs=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
bc_libs=$("${flow[@]}" -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
[[ -n $wc_libs && -n $bc_libs ]] || fail "no corner libraries from the flow"

sta_tcl=$work/sta.tcl
sta_log=$work/sta.log
paths=$work/sta_paths.rpt
cat > "$sta_tcl" << EOF
define_corners WC BC
foreach lib {$wc_libs} { read_liberty -corner WC \$lib }
foreach lib {$bc_libs} { read_liberty -corner BC \$lib }
read_verilog $netlist
link_design yws_$variant
read_sdc $root/syn/constraints.sdc
report_units

puts "== check_setup"
check_setup -verbose -no_clock -unconstrained_endpoints -loops

puts "== setup WC"
report_checks -path_delay max -corner WC -format summary -group_path_count 5
report_tns -max
report_checks -path_delay max -corner WC -group_path_count 5 -fields {fanout} > $paths
puts "== hold BC"
report_checks -path_delay min -corner BC -format summary -group_path_count 5
puts "== setup BC"
report_checks -path_delay max -corner BC -format slack_only
puts "== hold WC"
report_checks -path_delay min -corner WC -format slack_only
puts "== worst setup path WC"
report_checks -path_delay max -corner WC -fields {fanout}
EOF

sta -no_init -no_splash -exit "$sta_tcl" > "$sta_log" 2>&1 || fail "sta failed, see $sta_log"

# An exception or port that matched nothing means the constraints are stale
if grep -E "^(Error|Warning [0-9]+: .*constraints\.sdc)" "$sta_log"; then
  fail "constraint errors in $sta_log"
fi
for section in "time 1ps" "== setup WC" "== hold BC" "== worst setup path WC" "slack ("; do
  grep -qF "$section" "$sta_log" || fail "no '$section' in $sta_log"
done

sed -n '/^== check_setup/,$p' "$sta_log" | grep -v "^Warning 1111"
echo "five worst setup paths at WC in $paths"

# ============================================================================
# Timing after port buffering and design repair
# ============================================================================

# The netlist above is timed as mapped, so a flop that drives a whole bank's
# macro pins through one gate, or a port without a buffer, shows the delay of
# an unbuffered net. The flow buffers the ports and repairs slew, capacitance
# and fanout before placement, so the same netlist is timed again after those
# two steps, still without placement or wires.
command -v openroad > /dev/null || fail "missing tool openroad"
tech_lef=$("${flow[@]}" -s print-TECH_LEF | sed -n 's/^TECH_LEF: //p')
sc_lef=$("${flow[@]}" -s print-SC_LEF | sed -n 's/^SC_LEF: //p')
macro_lefs=$("${flow[@]}" -s print-ADDITIONAL_LEFS | sed -n 's/^ADDITIONAL_LEFS: //p')
[[ -n $tech_lef && -n $sc_lef && -n $macro_lefs ]] || fail "no LEF files from the flow"

repair_tcl=$work/repair.tcl
repair_log=$work/repair.log
cat > "$repair_tcl" << EOF
define_corners WC BC
foreach lib {$wc_libs} { read_liberty -corner WC \$lib }
foreach lib {$bc_libs} { read_liberty -corner BC \$lib }
read_lef $tech_lef
read_lef $sc_lef
foreach lef {$macro_lefs} { read_lef \$lef }
read_verilog $netlist
link_design yws_$variant
read_sdc $root/syn/constraints.sdc
buffer_ports -inputs -outputs
repair_design
puts "== repaired setup WC"
report_checks -path_delay max -corner WC -format summary -group_path_count 5
report_tns -max
puts "== repaired hold BC"
report_checks -path_delay min -corner BC -format summary -group_path_count 5
puts "== repaired worst setup path WC"
report_checks -path_delay max -corner WC -fields {fanout}

# With the ideal clock a flop that drives a macro data pin directly can miss
# the macro's hold time by a few picoseconds. Layout repairs hold after clock
# tree synthesis, and the same repair is run here on the unplaced netlist.
repair_timing -hold
puts "== hold-repaired hold BC"
report_checks -path_delay min -corner BC -format summary -group_path_count 5
puts "== hold-repaired setup WC"
report_checks -path_delay max -corner WC -format summary -group_path_count 5
report_tns -max
EOF

openroad -no_init -exit "$repair_tcl" > "$repair_log" 2>&1 || fail "openroad failed, see $repair_log"
for section in "== repaired setup WC" "== repaired hold BC" "== repaired worst setup path WC" \
               "== hold-repaired hold BC" "== hold-repaired setup WC" "tns max" "slack ("; do
  grep -qF "$section" "$repair_log" || fail "no '$section' in $repair_log"
done
grep -E "RSZ-00(27|28|34|36|38|39)" "$repair_log" || true
sed -n '/^== repaired setup WC/,$p' "$repair_log"
