#!/usr/bin/env bash
# Hickory-AXI performance-monitor smoke check: builds hk_perf_tb (hk_perf alone, bringup-min
# sizes) into build/unit/perf/, runs it on its fixed seeds, one log per run, and prints
# "HK_UNIT perf PASSED" or "HK_UNIT perf FAILED (<reason>)" last. A run passes only with exit
# code 0, its "HK_TEST perf_smoke PASSED" line and no %Error line.
# Environment: OUT (default build/unit/perf), SEEDS (default "1 2 3").
set -u
cd "$(dirname "$0")/../../.."
OUT=${OUT:-build/unit/perf}
SEEDS=${SEEDS:-"1 2 3"}
mkdir -p "$OUT"
# -Wno-WIDTHTRUNC, -Wno-WIDTHEXPAND: the random stimulus assigns $urandom to signals of every
# width and the model widens fields to int; its comparisons are of full 32-bit values.
if ! verilator --binary --timing --assert --timescale 1ns/1ps +1364-2005ext+v \
    --top-module hk_perf_tb --x-assign unique --x-initial unique -O2 -j 2 \
    -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
    -f dv/unit/perf/hk_perf_tb.f -Mdir "$OUT/obj" -o hk_perf_tb > "$OUT/build.log" 2>&1; then
  grep -m 10 -E '%(Error|Warning)' "$OUT/build.log"
  echo "HK_UNIT perf FAILED (build, see $OUT/build.log)"
  exit 1
fi
if grep -q '%Warning' "$OUT/build.log"; then
  grep -m 10 '%Warning' "$OUT/build.log"
  echo "HK_UNIT perf FAILED (build warnings, see $OUT/build.log)"
  exit 1
fi
fail=0
for seed in $SEEDS; do
  log=$OUT/perf_smoke.seed$seed.log
  "$OUT/obj/hk_perf_tb" +HK_SEED="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q '^HK_TEST perf_smoke PASSED' "$log" && \
      ! grep -q -E '%(Error|Fatal)' "$log"; then
    echo "PASS perf_smoke seed $seed $(grep -h '^HK_RESULT perf_smoke' "$log")"
  else
    echo "FAIL perf_smoke seed $seed: $(grep -m 1 -E 'HK_PERF_ERROR|%Error|HK_TEST' "$log")"
    fail=1
  fi
done
if [ $fail -ne 0 ]; then
  echo "HK_UNIT perf FAILED (a seed failed)"
  exit 1
fi
echo "HK_UNIT perf PASSED"
