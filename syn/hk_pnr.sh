#!/usr/bin/env bash
# Hickory-AXI: make pnr. The stock OpenROAD flow (ASAP7, syn/config.mk) on the smallest shipped
# configuration, unit by unit: one hierarchical synthesis of the whole configuration keeps the
# units (the top level's children above SYNTH_MINIMUM_KEEP_SIZE), the netlist is split into one
# netlist per unit (a unit repeated with the same cells is laid out once), and each unit runs
# floorplan to finish from its netlist with syn/hk_pnr_unit.sdc. syn/hk_pnr_report.tcl then
# prints the HK_PNR lines of each unit and fails on a missing report, a DRC violation or
# negative slack. The glue that the top level keeps outside the units is not laid out (said in
# the summary). Environment: PNR_CFG (default bringup_min), PNR_UNITS (unit names to lay out,
# default all of the list), PNR_JOBS (units at once, default 1), FLOW_HOME.
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
cfg=${PNR_CFG:-bringup_min}
flow=${FLOW_HOME:-/opt/orfs/flow}
work=$root/build/pnr/$cfg
mkdir -p "$work"
export TMPDIR=/tmp

# The asynchronous ports' clock periods (ps), as syn/hk_xbar.sdc gives them: instance path
# prefix of the port's converter and its period.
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
[ -s "$work/units.txt" ] || { echo "pnr: FAILED: no unit list"; exit 1; }

# 3. Each unit through the flow, then its report.
fail=0
run_unit() {
  local name=$1 path=$2 cells=$3
  local uwork=$work/u/$name period=2000 side2="" cdc=""
  for p in "${async_ports[@]}"; do
    if [ "${p% *}" = "$path" ]; then
      period=${p#* }
      case $path in
        *u_sub_conv) side2=m_; cdc=axi_sub ;;
        *u_mgr_conv) side2=s_; cdc=axi_mgr ;;
      esac
    fi
  done
  case $name in hk_u_hk_apb_cdc_*) side2=s_; cdc=apb ;; esac
  mkdir -p "$uwork"
  local args=(WORK_HOME="$uwork" DESIGN_NAME="$name" DESIGN_NICKNAME="$name"
    SYNTH_NETLIST_FILES="$work/units/$name.v" SDC_FILE="$root/syn/hk_pnr_unit.sdc"
    HK_PNR_PORT_PERIOD="$period" HK_PNR_SIDE2="$side2" HK_PNR_CDC="$cdc")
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

sel=${PNR_UNITS:-}
while read -r name path cells; do
  if [ -n "$sel" ] && ! [[ " $sel " == *" $name "* ]]; then continue; fi
  run_unit "$name" "$path" "$cells" || fail=1
done < "$work/units.txt"

echo "pnr: top-level glue outside the units: $(cat "$work/units_glue.txt") cells, not laid out"
if [ $fail -ne 0 ]; then echo "pnr: FAILED"; exit 1; fi
echo "pnr: passed"
