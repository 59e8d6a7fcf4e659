#!/usr/bin/env bash
# Hickory-AXI trace unit testbench (smoke checks of hk_trace): builds hk_trace_unit_tb for
# bringup-min and smartnic-main into $OUT/<config>/, runs the smoke test on its fixed seeds,
# one log per run, and prints "HK_UNIT trace PASSED" or "HK_UNIT trace FAILED (<reason>)" last.
# A run passes only with exit code 0, its "HK_TEST smoke PASSED" line and no %Error line.
# Environment: CONFIGS (default "bringup_min smartnic_main"), SEEDS (default "1 2 3"), JOBS
# (default 2), OUT (default build/unit/trace).
set -u
cd "$(dirname "$0")/../../.."

CONFIGS=${CONFIGS:-"bringup_min smartnic_main"}
SEEDS=${SEEDS:-"1 2 3"}
JOBS=${JOBS:-2}
OUT=${OUT:-build/unit/trace}

fail_reason=""
n_pass=0
n_fail=0
t0=$(date +%s)
for cfg in $CONFIGS; do
  dir=$OUT/$cfg
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert --timescale 1ns/1ps +1364-2005ext+v \
      --top-module hk_trace_unit_tb --x-assign unique --x-initial unique -O2 -j "$JOBS" \
      -f "dv/unit/trace/hk_trace_unit_tb_${cfg}.f" -Mdir "$dir/obj" -o hk_trace_unit_tb \
      > "$dir/build.log" 2>&1; then
    echo "BUILD-ERROR $cfg: see $dir/build.log"
    grep -m 10 -E '%(Error|Warning)' "$dir/build.log"
    fail_reason="build of $cfg failed"
    continue
  fi
  if grep -q '%Warning' "$dir/build.log"; then
    echo "BUILD-WARNING $cfg: see $dir/build.log"
    fail_reason="build warnings in $cfg"
    continue
  fi
  for seed in $SEEDS; do
    log=$dir/smoke.seed$seed.log
    "$dir/obj/hk_trace_unit_tb" +HK_SEED="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 +verilator+error+limit+20 > "$log" 2>&1
    rc=$?
    line=$(grep -E '^HK_TEST smoke (PASSED|FAILED)' "$log" | tail -n 1)
    if [ $rc -eq 0 ] && [ "$line" = "HK_TEST smoke PASSED" ] && \
        ! grep -q -E '%(Error|Fatal)' "$log"; then
      echo "PASS $cfg smoke seed $seed $(grep -h '^HK_RESULT' "$log" | tr '\n' ' ')"
      n_pass=$((n_pass + 1))
    else
      echo "FAIL $cfg smoke seed $seed: ${line:-no HK_TEST line (exit code $rc)};" \
        "first: $(grep -m 1 -E '%(Error|Fatal)|HK_TRACE_ERROR' "$log" | cut -c 1-200)"
      n_fail=$((n_fail + 1))
    fi
  done
done
echo "runs: $(( $(date +%s) - t0 )) s, $n_pass passed, $n_fail failed"
if [ -z "$fail_reason" ] && [ $n_pass -eq 0 ]; then fail_reason="no run passed"; fi
if [ -z "$fail_reason" ] && [ $n_fail -ne 0 ]; then fail_reason="$n_fail runs failed"; fi
if [ -n "$fail_reason" ]; then
  echo "HK_UNIT trace FAILED ($fail_reason)"
  exit 1
fi
echo "HK_UNIT trace PASSED"
