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
#   and the net's slack is split between the sides in proportion to their delays, each with a
#   wire allowance. A chain of units (the R path from the subordinate node's R slice through the
#   combinational response crossbar into the manager node's reorder input slice) is so held to
#   one period end to end.
# - Each unit, after layout, at the slow and fast corners: setup against its budgets, hold as
#   the receiving side of each boundary (syn/hk_pnr_unit.sdc: inputs credited with most of their
#   earliest arrival, no hold check at an output to another unit, the port's at a top-level
#   port).
# - The top-level glue (reset synchronizers, time counter, register-bus OR) is laid out as one
#   more unit, hk_u_glue (syn/hk_pnr_glue.tcl writes its netlist and its pins' nets).
# - The assembled design, after every unit is laid out: the top level's netlist of the
#   laid-out units, each with its routed netlist and extracted parasitics, with syn/hk_xbar.sdc
#   at both corners and propagated clocks (syn/hk_pnr_top.tcl). The wires between units are
#   not laid out (no top-level floorplan) and have no delay there; the top-level clock tree is
#   not built but modelled as one that balances the units: each unit's clock pins get the
#   delay that brings its reference register (the -reference_pin of its budgets) to the clock
#   arrival of the deepest unit's, per clock and corner, and the top-level ports' delays are
#   taken relative to that balanced arrival.
# Units run side by side: PNR_JOBS at a time (default 1), each flow with NUM_CORES of
# nproc / PNR_JOBS threads, largest first (smallest first with PNR_SMALL_FIRST=1); a unit is
# started only while the memory that the running ones are estimated to take (PNR_MEM_PER_KCELL
# MB per 1,000 cells plus 1,500 MB, the estimate 300 MB) leaves it room in PNR_MEM_MB
# (default: the memory available at the start less 2 GB).
# Environment: PNR_CFG (default bringup_min), PNR_UNITS (unit names to lay out, default all of
# the list), PNR_JOBS, PNR_SMALL_FIRST, PNR_MEM_PER_KCELL, PNR_MEM_MB, FLOW_HOME.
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
  if (ok && $1 !~ /^hk_(reset_sync|timestamp)/) print $1, path }' "$work/modules.txt" \
  > "$work/units/children.txt"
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
# instance path and cell count in units.txt (syn/hk_pnr_split.tcl); then the top level's own
# cells as the unit hk_u_glue, and the assembled top level's netlist (syn/hk_pnr_glue.tcl).
if [ ! -s "$work/units.txt" ]; then
  echo "pnr: splitting the netlist into units"
  { HK_PNR_NETLIST=$hier_nl HK_PNR_OUT=$work/units yosys -q -c syn/hk_pnr_split.tcl &&
    FLOW_HOME=$flow HK_PNR_NETLIST=$hier_nl HK_PNR_OUT=$work/units \
      yosys -q -c syn/hk_pnr_glue.tcl; } \
    > "$work/split.log" 2>&1 || { tail -n 20 "$work/split.log"
      rm -f "$work/units.txt"; echo "pnr: FAILED: netlist split"; exit 1; }
fi
[ -s "$work/units.txt" ] && [ -s "$work/top.json" ] || { echo "pnr: FAILED: no unit list"
  exit 1; }

# The glue's asynchronous port clock port_clk_i (glue_pins.txt names its top-level port,
# mgr_aclk[k] or sub_aclk[k]) has the period of that port's converter.
glue_period=""
glue_clk=$(awk '$1 == "port_clk_i" { print $2 }' "$work/units/glue_pins.txt" 2>/dev/null)
if [ -n "$glue_clk" ]; then
  conv=$(echo "$glue_clk" | sed -E 's/^(mgr|sub)_aclk\[([0-9]+)\]$/g_\1[\2].u_\1_conv/')
  for p in "${async_ports[@]}"; do [ "${p% *}" = "$conv" ] && glue_period=${p#* }; done
  [ -n "$glue_period" ] || { echo "pnr: FAILED: no period for the glue's clock $glue_clk"
    exit 1; }
fi

# 3. The boundary budgets: the unit pins mapped to the top level's nets, their timing in the
# whole configuration, one budget file per unit. The second clock of a two-clock unit: its
# instance path, clock role, pin prefix and period (the glue: pclk_ and port_ pins).
second_clocks=(u_apb_cdc pclk s_ 8000 glue pclk pclk_ 8000)
[ -n "$glue_period" ] && second_clocks+=(glue port port_ "$glue_period")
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

# 4. Each unit through the flow, then its report. Each unit writes its verdict (0 or 1) to
# $uwork/verdict and its peak memory to $uwork/time.log.
run_unit() {
  local name=$1 path=$2 cells=$3 cores=$4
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
  case $name in hk_u_hk_apb_cdc_*) cdc=apb ;; hk_u_glue) cdc=glue; period=$glue_period ;; esac
  mkdir -p "$uwork"
  rm -f "$uwork/verdict"
  if [ ! -s "$work/budget/$name.tcl" ]; then
    echo "HK_PNR $name FAIL no budget file" > "$uwork/report.lines"
    echo 1 > "$uwork/verdict"
    return
  fi
  # The die: the flow sizes the core from CORE_UTILIZATION; a unit with many pins for its cells
  # (a converter of a few hundred cells between two AXI interfaces) needs a longer perimeter for
  # its pins (about 0.1 um of edge per pin on M4/M5 at two tracks apart, taken twice here), so
  # its core margin grows to give the die at least that side. Core side estimated from the cell
  # count (about 0.14 um2 a cell at 40 % utilisation).
  local pins margin
  pins=$(grep -c '^hk_budget' "$work/budget/$name.tcl")
  margin=$(awk -v p="$pins" -v c="$cells" 'BEGIN { need = p * 0.048; core = sqrt(c * 0.14 / 0.40);
    m = (need - core) / 2; if (m < 1) m = 1; printf "%.1f", m }')
  # The hold repair's over-fix (syn/config.mk, 20 ps) is 10 ps on a unit under 1,000 cells: the
  # repair may add buffers up to a share of the unit's cells only, too few on a converter of a
  # few hundred cells that passes hundreds of bits through to a port (the report still requires
  # hold slack of 0 or more after routing).
  local hold_margin=20
  [ "$cells" -lt 1000 ] && hold_margin=10
  local args=(WORK_HOME="$uwork" DESIGN_NAME="$name" DESIGN_NICKNAME="$name" CORE_MARGIN="$margin"
    HOLD_SLACK_MARGIN="$hold_margin"
    SYNTH_NETLIST_FILES="$work/units/$name.v" SDC_FILE="$root/syn/hk_pnr_unit.sdc"
    HK_PNR_PORT_PERIOD="$period" HK_PNR_CDC="$cdc" HK_PNR_BUDGET="$work/budget/$name.tcl"
    NUM_CORES="$cores")
  if ! /usr/bin/time -v -o "$uwork/time.log" \
      make --no-print-directory -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
      HK_CFG="$cfg" HK_ROOT="$root" "${args[@]}" finish > "$uwork/flow.log" 2>&1; then
    { tail -n 20 "$uwork/flow.log"; echo "HK_PNR $name FAIL flow did not finish"; } \
      > "$uwork/report.lines"
    echo 1 > "$uwork/verdict"
    return
  fi
  flow_make "${args[@]}" run RUN_SCRIPT="$root/syn/hk_pnr_report.tcl" > "$uwork/report.log" 2>&1
  local rc=$?
  grep '^HK_PNR' "$uwork/report.log" > "$uwork/report.lines" ||
    echo "HK_PNR $name FAIL no report lines" > "$uwork/report.lines"
  if [ $rc -eq 0 ] && grep -q "^HK_PNR $name PASS" "$uwork/report.lines"; then
    echo 0 > "$uwork/verdict"
  else
    echo 1 > "$uwork/verdict"
  fi
}

# PNR_UNITS runs the named units; by default every unit of the list. Largest first.
fail=0
sel=${PNR_UNITS:-$(awk '{ print $1 }' "$work/units.txt")}
queue=()
for name in $sel; do
  line=$(awk -v n="$name" '$1 == n' "$work/units.txt")
  if [ -z "$line" ]; then
    echo "HK_PNR $name FAIL not a unit of $work/units.txt"
    fail=1
    continue
  fi
  queue+=("$line")
done
order=-k3,3nr
[ "${PNR_SMALL_FIRST:-0}" = 1 ] && order=-k3,3n
mapfile -t queue < <(printf '%s\n' "${queue[@]}" | awk 'NF' | sort $order)

jobs_max=${PNR_JOBS:-1}
ncores=$(nproc)
cores=$(( ncores / jobs_max )); [ $cores -lt 1 ] && cores=1
per_kcell=${PNR_MEM_PER_KCELL:-300}
mem_free=$(awk '/^MemAvailable:/ { print int($2 / 1024) }' /proc/meminfo)
mem_budget=${PNR_MEM_MB:-$(( mem_free - 2048 ))}
est() { echo $(( 1500 + $1 * per_kcell / 1000 )); }
declare -A running=()   # pid -> "name estimate"
used=0
reap() {
  local pid
  for pid in "${!running[@]}"; do
    if ! kill -0 "$pid" 2>/dev/null; then
      wait "$pid" 2>/dev/null
      set -- ${running[$pid]}
      used=$(( used - $2 ))
      cat "$work/u/$1/report.lines"
      [ "$(cat "$work/u/$1/verdict" 2>/dev/null)" = 0 ] || fail=1
      unset "running[$pid]"
    fi
  done
}
while [ ${#queue[@]} -gt 0 ] || [ ${#running[@]} -gt 0 ]; do
  reap
  started=0
  if [ ${#running[@]} -lt "$jobs_max" ]; then
    for i in "${!queue[@]}"; do
      read -r name path cells <<< "${queue[$i]}"
      e=$(est "$cells")
      if [ ${#running[@]} -eq 0 ] || [ $(( used + e )) -le "$mem_budget" ]; then
        echo "pnr: $name ($path, $cells cells, $cores threads): flow (log $work/u/$name/flow.log)"
        run_unit "$name" "$path" "$cells" "$cores" &
        running[$!]="$name $e"
        used=$(( used + e ))
        unset "queue[$i]"
        queue=("${queue[@]}")
        started=1
        break
      fi
    done
  fi
  [ $started -eq 0 ] && sleep 20
done

# 5. The assembled design: every unit laid out, timed together.
all=$(awk '{ print $1 }' "$work/units.txt")
left=$(for n in $all; do [[ " $(echo $sel) " == *" $n "* ]] || echo "$n"; done)
if [ -n "$left" ]; then
  echo "pnr: units not laid out in this run:" $left
  echo "HK_PNR top FAIL not timed: units not laid out in this run"
  fail=1
else
  missing=0
  for n in $all; do
    [ "$(cat "$work/u/$n/verdict" 2>/dev/null)" = 0 ] || missing=1
  done
  if [ $missing -ne 0 ]; then
    echo "HK_PNR top FAIL not timed: a unit did not pass"
    fail=1
  else
    echo "pnr: the assembled design (log $work/top/top.log)"
    mkdir -p "$work/top"
    flow_make WORK_HOME="$work/top" HK_PNR_WORK="$work" run \
      RUN_SCRIPT="$root/syn/hk_pnr_top.tcl" > "$work/top/top.log" 2>&1
    rc=$?
    grep '^HK_PNR' "$work/top/top.log" || echo "HK_PNR top FAIL no report lines"
    [ $rc -eq 0 ] && grep -q '^HK_PNR top PASS' "$work/top/top.log" || fail=1
  fi
fi
if [ $fail -ne 0 ]; then echo "pnr: FAILED"; exit 1; fi
echo "pnr: passed"
