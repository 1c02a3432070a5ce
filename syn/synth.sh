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
  echo "FAIL yws_$variant: $*"
  exit 1
}

# ============================================================================
# Tools
# ============================================================================

for tool in make yosys sta; do
  command -v "$tool" > /dev/null || fail "missing tool $tool"
done
[[ -f $flow_home/Makefile ]] || fail "no flow in $flow_home"

# The size and unit settings of a layout run are cleared, so the top is
# always built at full size
flow=(make -f "$flow_home/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
      FLOW_VARIANT="$variant" WORK_HOME="$work" NUM_CORES="${NUM_CORES:-3}"
      YWS_NUM_WARPS= YWS_NUM_LANES= YWS_UNIT=)

# ============================================================================
# Synthesis
# ============================================================================

# The flow rebuilds only on a changed source file, not on a changed
# configuration, so every run starts afresh
commit=$(git -C "$root" rev-parse --short HEAD 2> /dev/null) || commit=unknown
if [[ $commit != unknown && -n $(git -C "$root" status --porcelain 2> /dev/null) ]]; then
  commit="$commit with local changes"
fi
echo "== yws_$variant synthesis from commit $commit"

rm -rf "$work"
mkdir -p "$work"
start=$SECONDS
if ! "${flow[@]}" synth > "$work/flow.log" 2>&1; then
  tail -40 "$work/flow.log"
  fail "flow synthesis failed, see $work/flow.log"
fi
synth_minutes=$(( (SECONDS - start + 30) / 60 ))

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

printf '%-24s %s\n' "cells" "$cells" "area (um2)" "$area" "fakeram7_256x32 macros" "$macros" \
  "fakeregfile_64x64 tiles" "$regfiles"
echo "run: synthesis $synth_minutes min"

# The register file and the stack, and the L1's data array, are built on
# macros, so a top without them was not mapped as intended
problems=()
((macros > 0)) || problems+=("no fakeram7_256x32 macro")
if [[ $variant == l1 ]] && ((regfiles == 0)); then
  problems+=("no fakeregfile_64x64 tile")
fi

# Latches and loops only warn in the flow, so they are judged here
echo "== latch and loop warnings"
warnings=$(grep -hiE "latch inferred|found logic loop|combinational loop" \
  "$logs/1_1_yosys_canonicalize.log" "$logs/1_2_yosys.log" "$reports/synth_check.txt" \
  | sort | uniq -c | head -20 || true)
echo "${warnings:-none}"
[[ -z $warnings ]] || problems+=("latch or loop warnings in synthesis")
latch_cells=$(awk '$NF ~ /^D[HL]Lx[0-9]_ASAP7/ {count += $1} END {print count + 0}' "$stat")
echo "latch cells: $latch_cells"
((latch_cells == 0)) || problems+=("$latch_cells latch cells")

# ============================================================================
# Timing procedures
# ============================================================================

wc_libs=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
bc_libs=$("${flow[@]}" -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
[[ -n $wc_libs && -n $bc_libs ]] || fail "no corner libraries from the flow"

figures_tcl=$work/figures.tcl
reset_paths=$work/reset_paths.rpt
cat > "$figures_tcl" << 'EOF'
# Figure lines read by synth.sh, in ps
proc yws_slack { value } {
  if { abs($value) > 1e20 } {
    return none
  }
  return [format "%.2f" $value]
}

proc yws_figures { step } {
  foreach corner {WC BC} {
    foreach {check min_max} {setup max hold min} {
      set worst [sta::worst_slack -$min_max -scene $corner]
      set total [sta::total_negative_slack -$min_max -scene $corner]
      puts "figure $step $corner $check [yws_slack $worst] [yws_slack $total]"
    }
  }
}

proc yws_worst_paths { step } {
  foreach corner {WC BC} {
    foreach {check min_max} {setup max hold min} {
      puts "== $step $check $corner"
      report_checks -path_delay $min_max -scenes $corner -format end -group_path_count 5
    }
  }
}

# Async pins by cell, and the recovery and removal arcs of each cell in
# every library that holds it
proc yws_reset_arcs {} {
  global sta_recovery_removal_checks_enabled
  set sta_recovery_removal_checks_enabled 1
  puts "recovery and removal checks enabled: $sta_recovery_removal_checks_enabled"

  set pins {}
  foreach pin [all_registers -async_pins] {
    set cell [get_cells -of_objects $pin]
    dict incr pins "[get_property $cell ref_name] [get_property $pin lib_pin_name]"
  }
  if { [dict size $pins] == 0 } {
    error "no asynchronous set or reset pin in the design"
  }

  dict for {key count} $pins {
    lassign $key ref port
    set lib_cells [get_lib_cells -quiet */$ref]
    if { [llength $lib_cells] < 2 } {
      error "$ref is not in both corner libraries"
    }
    foreach lib_cell $lib_cells {
      set roles {}
      foreach arc_set [$lib_cell timing_arc_sets] {
        set role [$arc_set role]
        if { [get_name [$arc_set to]] eq $port && $role in {recovery removal} } {
          lappend roles "[get_name [$arc_set from]] -> $port $role"
        }
      }
      set roles [lsort -unique $roles]
      puts "reset arcs: [get_full_name $lib_cell] $port ($count pins): [join $roles {, }]"
      if { [lsearch -glob $roles "* recovery"] < 0 || [lsearch -glob $roles "* removal"] < 0 } {
        error "[get_full_name $lib_cell] has no recovery or no removal arc to $port"
      }
    }
  }
}

# Worst recovery, removal, setup and hold slack of the paths that start at
# the synchronizer, with the worst path of each written to the report
proc yws_reset_figures { step sync_cells report } {
  foreach corner {WC BC} {
    array unset worst
    array unset worst_pin
    foreach min_max {max min} {
      set path_ends [find_timing_paths -from $sync_cells -path_delay $min_max \
                       -scenes $corner -group_path_count 10]
      foreach path_end $path_ends {
        set role [$path_end check_role]
        if { $role in {recovery removal} } {
          set check $role
        } elseif { $min_max eq "max" } {
          set check setup
        } else {
          set check hold
        }
        set slack [sta::time_sta_ui [$path_end slack]]
        if { ![info exists worst($check)] || $slack < $worst($check) } {
          set worst($check) $slack
          set worst_pin($check) [$path_end pin]
        }
      }
    }

    foreach {check min_max} {recovery max removal min setup max hold min} {
      if { ![info exists worst($check)] } {
        puts "figure $step $corner reset_$check none"
        continue
      }
      puts "figure $step $corner reset_$check [yws_slack $worst($check)]"
      set stream [open $report a]
      puts $stream "==== $step, $corner, $check"
      close $stream
      report_checks -from $sync_cells -to $worst_pin($check) -path_delay $min_max \
        -scenes $corner -fields {fanout slew} >> $report
    }
  }
}
EOF

# ============================================================================
# Timing as mapped
# ============================================================================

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
source $figures_tcl
report_units

puts "== check_setup"
check_setup -verbose -no_clock -unconstrained_endpoints -loops

yws_figures mapped
yws_worst_paths mapped
report_checks -path_delay max -scenes WC -group_path_count 5 -fields {fanout} > $paths
puts "== mapped worst setup path WC"
report_checks -path_delay max -scenes WC -fields {fanout}
puts "== end"
EOF

start=$SECONDS
sta -no_init -no_splash -exit "$sta_tcl" > "$sta_log" 2>&1 || fail "sta failed, see $sta_log"
sta_minutes=$(( (SECONDS - start + 30) / 60 ))

# An exception or port that matched nothing means the constraints are stale
if grep -E "^(Error|Warning [0-9]+: .*constraints\.sdc)" "$sta_log"; then
  fail "constraint errors in $sta_log"
fi
for section in "time 1ps" "== check_setup" "== mapped setup WC" "== mapped hold BC" \
               "== mapped worst setup path WC" "== end"; do
  grep -qF "$section" "$sta_log" || fail "no '$section' in $sta_log"
done

# As mapped, the synchronizer's exception leaves its own paths and the
# outputs it drives unconstrained, so check_setup is judged after the repair
echo "== check_setup as mapped, not judged"
awk '/^== / {show = ($0 == "== check_setup"); next} show && NF && !/^(Warning 1111|figure )/' \
  "$sta_log"
echo "worst paths as mapped in $sta_log, five worst setup paths at WC in $paths"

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
rm -f "$reset_paths"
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
source $figures_tcl
report_units

# Without placement repair_design splits no net by location, so the
# synchronized reset would stay on one driver. Its pre-placement mode buffers
# high-fanout nets by gain instead.
buffer_ports -inputs -outputs
repair_design -pre_placement
puts "== design repaired"

# The exception on the synchronizer is removed once its net is buffered, as
# layout removes it after placement, and the reset paths are timed from here.
set sync_cells [get_cells -hierarchical *u_reset_sync*]
if { [llength \$sync_cells] == 0 } {
  error "no reset synchronizer cells found"
}
unset_path_exceptions -from \$sync_cells
if { [llength [find_timing_paths -from \$sync_cells -path_delay max]] == 0 } {
  error "no path from the reset synchronizer is timed after removing the exception"
}
puts "exception on [llength \$sync_cells] synchronizer cells removed"
yws_reset_arcs

puts "== check_setup repaired"
check_setup -verbose -no_clock -unconstrained_endpoints -loops
puts "== check_setup repaired end"

yws_figures repaired
yws_reset_figures repaired \$sync_cells $reset_paths
yws_worst_paths repaired
puts "== repaired worst setup path WC"
report_checks -path_delay max -scenes WC -fields {fanout}

# With the ideal clock a flop that drives a macro data pin directly can miss
# the macro's hold time by a few picoseconds. Layout repairs hold after clock
# tree synthesis, and the same repair is run here on the unplaced netlist.
puts "== hold repair"
repair_timing -hold
puts "== hold repaired"

yws_figures hold-repaired
yws_reset_figures hold-repaired \$sync_cells $reset_paths
yws_worst_paths hold-repaired
puts "== end"
EOF

start=$SECONDS
openroad -no_init -no_splash -threads "${NUM_CORES:-3}" -exit "$repair_tcl" > "$repair_log" 2>&1 \
  || fail "openroad failed, see $repair_log"
repair_minutes=$(( (SECONDS - start + 30) / 60 ))

if grep -E "^\[ERROR|^Error" "$repair_log"; then
  fail "errors in $repair_log"
fi
for section in "time 1ps" "== design repaired" "synchronizer cells removed" "reset arcs: " \
               "== check_setup repaired" "== check_setup repaired end" \
               "== repaired setup WC" "== repaired worst setup path WC" "== hold repaired" \
               "== hold-repaired hold BC" "== end"; do
  grep -qF "$section" "$repair_log" || fail "no '$section' in $repair_log"
done
[[ -s $reset_paths ]] || fail "missing $reset_paths"

grep -E "^(exception on|recovery and removal checks|reset arcs: )" "$repair_log"

# Unconstrained endpoints, unclocked registers and loops are findings
setup_findings=$(awk '/^== check_setup repaired end/ {show = 0; next} show && NF
                      /^== check_setup repaired$/ {show = 1}' "$repair_log")
echo "== check_setup after the repair"
echo "${setup_findings:-none}"
[[ -z $setup_findings ]] || problems+=("check_setup findings after the repair")
grep -E "RSZ-00(27|28|34|36|38|39)" "$repair_log" || true
sed -n '/^== hold-repaired setup WC/,/^== end/p' "$repair_log" | grep -vE "^(figure |== end)" || true
echo "worst paths after each repair in $repair_log, synchronized-reset paths in $reset_paths"

# ============================================================================
# Slack summary
# ============================================================================

figures=$work/figures.txt
grep -h "^figure " "$sta_log" "$repair_log" > "$figures" || true

echo "== slack (ps)"
printf '%-14s %-6s %12s %14s %12s %14s\n' step corner setup "setup TNS" hold "hold TNS"
for step in mapped repaired hold-repaired; do
  for corner in WC BC; do
    awk -v step="$step" -v corner="$corner" '
      $2 == step && $3 == corner && $4 == "setup" {setup = $5; setup_total = $6}
      $2 == step && $3 == corner && $4 == "hold"  {hold = $5; hold_total = $6}
      END {printf "%-14s %-6s %12s %14s %12s %14s\n", step, corner, setup, setup_total, hold, hold_total}
    ' "$figures"
  done
done

echo "== synchronized reset slack (ps)"
printf '%-14s %-6s %12s %12s %12s %12s\n' step corner recovery removal setup hold
for step in repaired hold-repaired; do
  for corner in WC BC; do
    awk -v step="$step" -v corner="$corner" '
      $2 == step && $3 == corner && $4 ~ /^reset_/ {value[substr($4, 7)] = $5}
      END {printf "%-14s %-6s %12s %12s %12s %12s\n", step, corner,
             value["recovery"], value["removal"], value["setup"], value["hold"]}
    ' "$figures"
  done
done
printf 'run: sta %d min, openroad %d min\n' "$sta_minutes" "$repair_minutes"

# ============================================================================
# Verdict
# ============================================================================

# Only the final netlist is judged. The mapped figures are reported alone,
# because the flow's buffering repairs the electrical failures behind them.
number='^-?[0-9]+\.[0-9]+$'

unparsed=$(awk '
  !($2 ~ /^(mapped|repaired|hold-repaired)$/ && $3 ~ /^(WC|BC)$/ &&
    (($4 ~ /^(setup|hold)$/ && NF == 6) || ($4 ~ /^reset_(recovery|removal|setup|hold)$/ && NF == 5)))
' "$figures")
if [[ -n $unparsed ]]; then
  problems+=("unparsed figure line '$(head -1 <<< "$unparsed")'")
fi

figure_value() {
  local step=$1 corner=$2 check=$3 field=$4
  local lines
  lines=$(awk -v step="$step" -v corner="$corner" -v check="$check" \
            '$2 == step && $3 == corner && $4 == check' "$figures")
  if [[ $(printf '%s\n' "$lines" | grep -c .) -ne 1 ]]; then
    echo "missing"
    return
  fi
  printf '%s\n' "$lines" | awk -v field="$field" '{print $field}'
}

for step in mapped repaired hold-repaired; do
  for corner in WC BC; do
    checks=(setup hold)
    if [[ $step != mapped ]]; then
      checks+=(reset_recovery reset_removal reset_setup reset_hold)
    fi
    for check in "${checks[@]}"; do
      worst=$(figure_value "$step" "$corner" "$check" 5)
      if [[ $step == mapped ]]; then
        # An unconstrained mapped check is reported as none and not judged
        [[ $worst =~ $number || $worst == none ]] || problems+=("$step $corner $check $worst")
        continue
      fi
      if ! [[ $worst =~ $number ]]; then
        problems+=("$step $corner $check slack $worst")
      elif [[ $step == hold-repaired && $worst == -* ]]; then
        problems+=("$step $corner $check slack $worst ps")
      fi
      if [[ $check == setup || $check == hold ]]; then
        total=$(figure_value "$step" "$corner" "$check" 6)
        # A total is judged wherever its worst slack is
        if [[ $worst =~ $number && ! $total =~ $number ]] \
           || ! [[ $total =~ $number || $total == none ]]; then
          problems+=("$step $corner $check TNS $total")
        elif [[ $step == hold-repaired && $total == -* ]]; then
          problems+=("$step $corner $check TNS $total ps")
        fi
      fi
    done
  done
done

if (( ${#problems[@]} > 0 )); then
  listed=$(printf '%s, ' "${problems[@]}")
  echo "FAIL yws_$variant: ${listed%, }"
  exit 1
fi
echo "PASS yws_$variant: macros mapped, no latch, loop or check_setup finding, and no negative" \
  "setup, hold, recovery or removal slack at WC or BC after the hold repair"
