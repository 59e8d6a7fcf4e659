#!/usr/bin/env bash
# Hickory-AXI: make netlist-test. Synthesizes bringup-min with the stock flow (as make synth
# does, into build/syn/bringup_min; NETLIST=<file> takes an existing netlist instead), then runs
# the smoke test dv/netlist/hk_nl_tb.v in Icarus twice, from X: on the RTL, and on the netlist
# with the ASAP7 standard-cell models (timing checks off) and the RAM macro models of
# dv/models/asap7. Each run must print "HK_NL PASSED"; logs in build/netlist/.
set -uo pipefail
cd "$(dirname "$0")/../.."
root=$PWD
flow=${FLOW_HOME:-/opt/orfs/flow}
out=build/netlist
mkdir -p "$out"
export TMPDIR=/tmp

for tool in iverilog vvp yosys; do
  command -v $tool >/dev/null || { echo "netlist-test: FAILED: $tool not found"; exit 1; }
done
nl=${NETLIST:-}
if [ -z "$nl" ]; then
  nl=$root/build/syn/bringup_min/results/asap7/hk_xbar_bringup_min/base/1_2_yosys.v
  echo "netlist-test: synthesis of bringup-min (log $out/synth.log)"
  make --no-print-directory -f "$flow/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    HK_CFG=bringup_min HK_ROOT="$root" WORK_HOME="$root/build/syn/bringup_min" synth \
    > "$out/synth.log" 2>&1 || { tail -n 20 "$out/synth.log"
      echo "netlist-test: FAILED: synthesis"; exit 1; }
fi
[ -s "$nl" ] || { echo "netlist-test: FAILED: no netlist $nl"; exit 1; }

tb=(dv/netlist/hk_nl_tb.v dv/netlist/hk_nl_mgr.v dv/netlist/hk_nl_sub.v)
sc=$flow/platforms/asap7/verilog/stdcell
cells=("$sc"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_TT_201020.v "$sc"/asap7sc7p5t_SEQ_RVT_TT_220101.v
       "$sc"/empty.v dv/models/asap7/*.v)
fail=0
run() {
  local name=$1
  shift
  if ! iverilog -g2005 -gno-specify -DHK_CFG_BRINGUP_MIN -I rtl/include -s hk_nl_tb \
      -o "$out/$name.vvp" "$@" "${tb[@]}" > "$out/$name.build.log" 2>&1; then
    grep -v 'sorry: ifnone' "$out/$name.build.log" | head -n 20
    echo "netlist-test: $name FAILED: build"
    fail=1
    return
  fi
  timeout 3600 vvp -n "$out/$name.vvp" > "$out/$name.log" 2>&1
  if grep -q '^HK_NL PASSED' "$out/$name.log" && ! grep -q '^HK_NL \(ERROR\|FAILED\)' \
      "$out/$name.log"; then
    echo "netlist-test: $name $(grep '^HK_NL PASSED' "$out/$name.log")"
  else
    grep '^HK_NL' "$out/$name.log" | head -n 20
    echo "netlist-test: $name FAILED (log $out/$name.log)"
    fail=1
  fi
}
run rtl -c rtl/hk_rtl.f
run netlist "$nl" "${cells[@]}"
[ $fail -eq 0 ] && echo "netlist-test: passed" || { echo "netlist-test: FAILED"; exit 1; }
