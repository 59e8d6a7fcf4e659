#!/usr/bin/env bash
# Hickory-AXI: make pnr. The stock OpenROAD flow (ASAP7, syn/config.mk) on the smallest shipped
# configuration, unit by unit: one hierarchical synthesis of the whole configuration keeps the
# units (the top level's children), the netlist is split into one netlist per unit (a unit
# repeated with the same cells is laid out once), and each unit runs floorplan to finish from
# its netlist with syn/hk_pnr_unit.sdc. syn/hk_pnr_report.tcl then prints the HK_PNR lines of
# each unit and fails on a missing report, a DRC violation or negative slack.
# What is timed where:
# - Whole paths, unit to unit through the top-level glue, before placement: the hierarchical
#   netlist with syn/hk_xbar.sdc (syn/hk_pnr_budget.tcl, slow corner). Its arrival and slack at
#   every unit pin give the boundary budgets (syn/hk_pnr_budget.py): at each boundary the
#   driving unit's output delay and the receiving units' input delay add up to one period,
#   and the net's slack is split between the sides in proportion to their delays. A chain of
#   units (the R path from the subordinate node's R slice through the combinational response
#   crossbar into the manager node's reorder input slice) is so held to one period end to end.
# - Each unit, after layout, at the slow and fast corners: setup against its budgets, hold with
#   minimum delays of 0 at its pins (each side of a boundary meets hold alone).
# - Not timed after layout: the assembled design (no top-level timing of the laid-out units
#   together), and the top-level glue (reset synchronizers, time counter, register-bus OR and
#   the wiring between units), which is not laid out; its cell count is printed at the end.
# Environment: PNR_CFG (default bringup_min), PNR_UNITS (unit names to lay out, default all of
# the list), FLOW_HOME.
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
cfg=${PNR_CFG:-bringup_min}
flow=${FLOW_HOME:-/opt/orfs/flow}
work=$root/build/pnr/$cfg
mkdir -p "$work"
export TMPDIR=/tmp

# The asynchronous ports' clock periods (ps), as syn/hk_xbar.sdc gives them: instance path
# of the port's converter and its period. Every other converter is synchronous: its port clock
# is aclk.
case $cfg in
  bringup_min) async_ports=("g_sub[1].u_sub_conv 1600") ;;
  smartnic_main) async_ports=("g_mgr[4].u_mgr_conv 1600" "g_sub[0].u_sub_conv 4000"
                              "g_sub[1].u_sub_conv 4000" "g_sub[2].u_sub_conv 4000"
                              "g_sub[3].u_sub_conv 4000" "g_sub[6].u_sub_conv 1600") ;;
  *) echo "pnr: FAILED: unknown configuration $cfg"; exit 1 ;;
esac

flow_make() {
  make --no-print-directory -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    HK_CFG="$cfg" HK_ROOT="$root" "$@"
}

# 1. The units: the top level's direct children (instance path: generate scopes g_*, then one
# instance u_*), from the elaborated hierarchy, but for the reset synchronizers and the time
# counter, which stay in the top level's glue. Then the hierarchical synthesis of the whole
# configuration that keeps exactly those modules (SYNTH_KEEP_MODULES through HK_KEEP_FILE in
# syn/config.mk; nothing is kept by size).
mkdir -p "$work/units"
yosys -q -p "read_slang --keep-hierarchy -f rtl/hk_$cfg.f; hierarchy -top hk_xbar; \
  tee -q -o $work/modules.txt ls" > "$work/elab.log" 2>&1 || { tail -n 20 "$work/elab.log"
    echo "pnr: FAILED: elaboration"; exit 1; }
awk '{ k = index($1, "$hk_xbar."); if (k == 0) next; path = substr($1, k + 9);
  n = split(path, c, "."); ok = (c[n] ~ /^u_/); for (i = 1; i < n; i++) if (c[i] !~ /^g_/) ok = 0;
  if (ok && $1 !~ /^hk_(reset_sync|timestamp)/) print $1, path }' "$work/modules.txt" > "$work/units/children.txt"
[ -s "$work/units/children.txt" ] || { echo "pnr: FAILED: no unit found"; exit 1; }
awk '{ print $1 }' "$work/units/children.txt" > "$work/keep.txt"
hier=$work/hier
hier_nl=$hier/results/asap7/hk_xbar_$cfg/base/1_2_yosys.v
if [ ! -s "$hier_nl" ]; then
  echo "pnr: synthesis of $cfg, $(wc -l < "$work/keep.txt") units kept (log $work/hier_synth.log)"
  flow_make WORK_HOME="$hier" SYNTH_HIERARCHICAL=1 SYNTH_MINIMUM_KEEP_SIZE=1000000000 \
    HK_KEEP_FILE="$work/keep.txt" "$hier_nl" > "$work/hier_synth.log" 2>&1 || {
      tail -n 20 "$work/hier_synth.log"; echo "pnr: FAILED: synthesis"; exit 1; }
fi

# 2. One netlist per unit, written flat under a plain name (hk_u_<module>_<n>), with the
# instance path and cell count in units.txt; the cells left in the top level (glue) counted.
if [ ! -s "$work/units.txt" ]; then
  echo "pnr: splitting the netlist into units"
  HK_PNR_NETLIST=$hier_nl HK_PNR_OUT=$work/units yosys -q -c syn/hk_pnr_split.tcl \
    > "$work/split.log" 2>&1 || { tail -n 20 "$work/split.log"
      echo "pnr: FAILED: netlist split"; exit 1; }
fi
[ -s "$work/units.txt" ] && [ -s "$work/top.json" ] || { echo "pnr: FAILED: no unit list"
  exit 1; }

# 3. The boundary budgets: the unit pins mapped to the top level's nets, their timing in the
# whole configuration, one budget file per unit. The second clock of a two-clock unit: its
# instance path, clock role, pin prefix and period.
second_clocks=(u_apb_cdc pclk s_ 8000)
for p in "${async_ports[@]}"; do
  case ${p% *} in
    *u_sub_conv) second_clocks+=("${p% *}" port m_ "${p#* }") ;;
    *u_mgr_conv) second_clocks+=("${p% *}" port s_ "${p#* }") ;;
  esac
done
mkdir -p "$work/budget"
if [ ! -s "$work/budget/summary.txt" ]; then
  echo "pnr: boundary budgets (log $work/budget.log)"
  { python3 syn/hk_pnr_budget.py map "$work" &&
    flow_make WORK_HOME="$hier" HK_PNR_BUDGET_DIR="$work/budget" run \
      RUN_SCRIPT="$root/syn/hk_pnr_budget.tcl" &&
    python3 syn/hk_pnr_budget.py budget "$work" "${second_clocks[@]}"; } \
    > "$work/budget.log" 2>&1 || {
      tail -n 20 "$work/budget.log"; echo "pnr: FAILED: boundary budgets"; exit 1; }
fi
cat "$work/budget/summary.txt"

# 4. Each unit through the flow, then its report.
fail=0
run_unit() {
  local name=$1 path=$2 cells=$3
  local uwork=$work/u/$name period="" cdc=""
  for p in "${async_ports[@]}"; do
    if [ "${p% *}" = "$path" ]; then
      period=${p#* }
      case $path in
        *u_sub_conv) cdc=axi_sub ;;
        *u_mgr_conv) cdc=axi_mgr ;;
      esac
    fi
  done
  case $name in hk_u_hk_apb_cdc_*) cdc=apb ;; esac
  [ -s "$work/budget/$name.tcl" ] || { echo "HK_PNR $name FAIL no budget file"; return 1; }
  mkdir -p "$uwork"
  local args=(WORK_HOME="$uwork" DESIGN_NAME="$name" DESIGN_NICKNAME="$name"
    SYNTH_NETLIST_FILES="$work/units/$name.v" SDC_FILE="$root/syn/hk_pnr_unit.sdc"
    HK_PNR_PORT_PERIOD="$period" HK_PNR_CDC="$cdc" HK_PNR_BUDGET="$work/budget/$name.tcl")
  echo "pnr: $name ($path, $cells cells): flow (log $uwork/flow.log)"
  if ! flow_make "${args[@]}" finish > "$uwork/flow.log" 2>&1; then
    tail -n 20 "$uwork/flow.log"
    echo "HK_PNR $name FAIL flow did not finish"
    return 1
  fi
  flow_make "${args[@]}" run RUN_SCRIPT="$root/syn/hk_pnr_report.tcl" > "$uwork/report.log" 2>&1
  local rc=$?
  grep '^HK_PNR' "$uwork/report.log" || echo "HK_PNR $name FAIL no report lines"
  [ $rc -eq 0 ] && grep -q "^HK_PNR $name PASS" "$uwork/report.log"
}

# PNR_UNITS runs the named units in its order; by default every unit of the list.
sel=${PNR_UNITS:-$(awk '{ print $1 }' "$work/units.txt")}
for name in $sel; do
  line=$(awk -v n="$name" '$1 == n' "$work/units.txt")
  if [ -z "$line" ]; then
    echo "HK_PNR $name FAIL not a unit of $work/units.txt"
    fail=1
    continue
  fi
  read -r name path cells <<< "$line"
  run_unit "$name" "$path" "$cells" || fail=1
done

echo "pnr: top-level glue outside the units: $(cat "$work/units_glue.txt") cells, not laid out"
left=$(awk '{ print $1 }' "$work/units.txt" | while read -r n; do
  [[ " $(echo $sel) " == *" $n "* ]] || echo "$n"; done)
if [ -n "$left" ]; then
  echo "pnr: units not laid out in this run:" $left
  fail=1
fi
if [ $fail -ne 0 ]; then echo "pnr: FAILED"; exit 1; fi
echo "pnr: passed"
