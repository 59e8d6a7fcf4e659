#!/usr/bin/env bash
# Hickory-AXI top-level tests: builds the testbench once per configuration with Verilator, runs
# every test of the list below on its fixed seeds (in parallel, up to nproc runs), writes one log
# per run to $TEST_ROOT/<config>/, prints one line per run and closes with "N passed, N failed".
# A run passes only with exit code 0, its "HK_TEST <name> PASSED" line and no %Error or %Fatal
# line in its log. Tests listed in dv/known_failures.txt are reported as known failures and do
# not fail the exit code; a listed test that passes is reported too.
# Environment: CONFIGS (default "bringup_min smartnic_main"), TESTS (names, default all),
# JOBS (default nproc), COVERAGE=1 (line, branch and covergroup coverage build and data files),
# UNITS (unit testbench names of dv/unit/, default all; "none" runs none), PERF=1 (the
# benchmark list below instead of the test list, every run with +HK_FABRIC_CLK: make perf),
# FULL=1 (the test list plus FULL_LIST, the smartnic-main runs that CI leaves out: make test-full),
# TEST_ROOT (default build/test: the build and log folder, one subfolder per configuration),
# BUILD=0 (run an existing build of TEST_ROOT without rebuilding it), BUILD_JOBS (Verilator -j,
# default JOBS).
# Unit testbenches: each dv/unit/<unit>/run.sh builds and runs its own testbench; it passes with
# exit code 0 and a last line "HK_UNIT <unit> PASSED". Its log is build/unit/<unit>.log. The
# unit runs share the job slots with the top-level runs.
set -u
cd "$(dirname "$0")/.."

# Test list: name, fixed seeds and, optionally, the configurations the test applies to
# ("name:seeds" or "name:seeds:config,config"), longest first so that the long runs start early.
TEST_LIST=(
  # Random and directed tests of the core. smartnic-main runs one seed of each where bringup-min
  # runs several: its model simulates about ten times slower, and CI has 2 cores.
  "rand_traffic:1,2,3:bringup_min"
  "rand_traffic:1:smartnic_main"
  "w_order_deadlock:1,2:bringup_min"
  "reset_under_traffic:1,2:bringup_min"
  "decerr_mix:1,2:bringup_min"
  "id_reuse:1"
  "w_order_full:1"
  "addr_map:1"
  "smoke:1"
  "regs:1"
  "reg_map:1:bringup_min"
  "regs_presetn:1:bringup_min"
  "regs_aresetn:1:bringup_min"
  "latency:1"
  "throughput:1"
  # Exclusive accesses and atomics.
  "exatom_rand:1,2:bringup_min"
  "exatom_rand:1:smartnic_main"
  "excl_fail_intervening:1:bringup_min"
  "excl_monitor_replace:1:bringup_min"
  "excl_split_race:1"
  "atomic_read_overlap:1:bringup_min"
  "atomic_error:1:bringup_min"
  "exatom_pairs:1,2:bringup_min"
  "excl_spin_fair:1:bringup_min"
  "excl_spin_tight:1:bringup_min"
  "excl_spin_fair:1:smartnic_main"
  "excl_spin_tight:1:smartnic_main"
  "excl_poll_hang:1"
  "excl_bhold_stream:1"
  "excl_leave_mismatch:1"
  "excl_bhold_cap:1:smartnic_main"
  "excl_arm_decide_race:1"
  "lock_edges:1:bringup_min"
  "excl_slverr:1:bringup_min"
  "atomic_illegal:1:bringup_min"
  "atomic_after_write:1:bringup_min"
  "atomic_upper_compare:1"
  "atomic_park_move:1"
  "decerr_atomic:1"
  # Traffic from the first edge after the reset pin's release.
  "first_edge:1"
  "first_edge_conv:1:smartnic_main"
  # Width and clock conversion.
  "width_mix:1,2:bringup_min"
  "width_mix:1:smartnic_main"
  "clock_mix:1"
  "clock_mix_alt:1"
  "port_reset_sub:1,2,3:bringup_min"
  "port_reset_mgr:1:smartnic_main"
  # Two-level arbitration.
  "tdma_share:1"
  "tdma_swap:1:bringup_min"
  "tdma_wait:1"
  "swap_fw_rewrite:1"
  "arb_prio:1:bringup_min"
  "arb_badprog:1:bringup_min"
  "arb_hotspot:1"
  # QoS regulators.
  "qos_rate:1:bringup_min"
  "qos_outstanding:1:bringup_min"
  "qos_elevate:1:bringup_min"
  "qos_override:1:bringup_min"
  "qos_badprog:1:bringup_min"
  "qos_out_disable:1:bringup_min"
  # Performance monitor and trace. The long runs are in bringup-min only: in smartnic-main they
  # take 50 to 270 s each (about 1,000 cycles/s), past CI's time on 2 cores (README, known
  # issues); smartnic-main keeps the shorter ones.
  "perf_count:1,2:bringup_min"
  "perf_causes:1:bringup_min"
  "perf_hist:1:bringup_min"
  "perf_snapshot:1:bringup_min"
  "perf_overflow:1:bringup_min"
  "perf_badprog:1:bringup_min"
  "trace_wrap:1,2:bringup_min"
  "trace_stop:1:bringup_min"
  "trace_burst:1:bringup_min"
  "trace_trigger:1:bringup_min"
  "perf_thr:1,2:bringup_min"
  "trace_badprog:1:bringup_min"
  # Firewall and fault log.
  "fw_rewrite:1,2:bringup_min"
  "fw_rewrite:1:smartnic_main"
  "fw_rand:1,2:bringup_min"
  "fw_perm:1:bringup_min"
  "fw_reset:1:bringup_min"
  "flog_pop_same:1:bringup_min"
  "fw_lock:1:bringup_min"
  "fw_overlap:1:bringup_min"
  "fw_default:1:bringup_min"
  "fw_badinput:1:bringup_min"
  "flog_ovf:1:bringup_min"
  "fw_irq:1:bringup_min"
  # Protection: a denial holds only its manager, the log's round-robin, a commit under traffic,
  # 4 KB crossings and faulty WLAST at a manager port, the debug manager's abort and time-out.
  "fw_deny_hold:1:bringup_min"
  "flog_rr:1:bringup_min"
  "fw_commit_starve:1:bringup_min"
  "mgr_cross4k:1:bringup_min"
  "fw_cross4k:1:bringup_min"
  "wlast_fault:1:bringup_min"
  "dbg_abort:1:bringup_min"
  # Debug manager and outstanding-transaction snapshot.
  "dbg_rw:1,2:bringup_min"
  "dbg_err:1:bringup_min"
  "snap_hung:1:bringup_min"
  "snap_live:1,2:bringup_min"
  # The C driver run against the RTL through the DPI-C bridge.
  "drv_smoke:1:bringup_min"
  "drv_regs:1:bringup_min"
  "drv_dbg:1"
  "drv_snap:1"
)

# Added by FULL=1 (make test-full): the smartnic-main runs of tests that CI runs in bringup-min
# only, so that CI's list fits its time on 2 cores (README, "Build and test").
FULL_LIST=(
  "dbg_rw:1:smartnic_main"
  "snap_live:1:smartnic_main"
  "w_order_deadlock:1:smartnic_main"
  "reset_under_traffic:2:smartnic_main"
  "decerr_mix:1:smartnic_main"
  "excl_fail_intervening:1:smartnic_main"
  "excl_monitor_replace:1:smartnic_main"
  "atomic_read_overlap:1:smartnic_main"
  "atomic_error:1:smartnic_main"
  "exatom_pairs:1:smartnic_main"
  "lock_edges:1:smartnic_main"
  "excl_slverr:1:smartnic_main"
  "atomic_illegal:1:smartnic_main"
  "port_reset_sub:1:smartnic_main"
  "tdma_swap:1:smartnic_main"
  "arb_prio:1:smartnic_main"
  "arb_badprog:1:smartnic_main"
  "qos_rate:1:smartnic_main"
  "qos_outstanding:1:smartnic_main"
  "qos_elevate:1:smartnic_main"
  "qos_override:1:smartnic_main"
  "qos_badprog:1:smartnic_main"
  "perf_hist:1:smartnic_main"
  "perf_badprog:1:smartnic_main"
  "trace_badprog:1:smartnic_main"
  "fw_perm:1:smartnic_main"
  "fw_reset:1:smartnic_main"
  "flog_pop_same:1:smartnic_main"
  "fw_lock:1:smartnic_main"
  "fw_overlap:1:smartnic_main"
  "fw_badinput:1:smartnic_main"
  "flog_ovf:1:smartnic_main"
  "fw_irq:1:smartnic_main"
  "dbg_err:1:smartnic_main"
  "snap_hung:1:smartnic_main"
  "drv_smoke:1:smartnic_main"
  "drv_regs:1:smartnic_main"
  "fw_deny_hold:1:smartnic_main"
  "flog_rr:1:smartnic_main"
  "fw_commit_starve:1:smartnic_main"
  "mgr_cross4k:1:smartnic_main"
  "fw_cross4k:1:smartnic_main"
  "wlast_fault:1:smartnic_main"
  "dbg_abort:1:smartnic_main"
)

# Benchmarks (PERF=1): the requirements' performance targets at smartnic-main with every port on
# the fabric clock; not part of the test target.
PERF_LIST=(
  "perf_uniform:1,2,3:smartnic_main"
  "perf_uniform_wide:1,2,3:smartnic_main"
  "perf_one_to_one:1:smartnic_main"
  # Writes whose AW leads their data by one cycle (the next AW with the previous burst's last W
  # beat): M1 -> S4 and M0 -> S0, and the 8-to-8 form.
  "perf_aw_lead:1:smartnic_main"
  "perf_aw_lead_one_to_one:1:smartnic_main"
  "perf_all_to_one:1:smartnic_main"
  "perf_latency:1:smartnic_main"
  # The first two targets with trace and all counters enabled.
  "perf_one_to_one_mon:1:smartnic_main"
  "perf_all_to_one_mon:1:smartnic_main"
  # The subordinate node: a local hazard never stalls the port (atomics, spinning exclusives,
  # a denial flood against the same run without them) and the atomics in flight at once.
  "perf_atomics:1:smartnic_main"
  "perf_spinlock:1:smartnic_main"
  "perf_deny_flood:1:smartnic_main"
  "perf_atomic_tput:1:smartnic_main"
)
RUN_ARGS=()
if [ "${FULL:-0}" = 1 ]; then
  TEST_LIST+=("${FULL_LIST[@]}")
fi
if [ "${PERF:-0}" = 1 ]; then
  TEST_LIST=("${PERF_LIST[@]}")
  RUN_ARGS+=(+HK_FABRIC_CLK)
fi

CONFIGS=${CONFIGS:-"bringup_min smartnic_main"}
JOBS=${JOBS:-$(nproc)}
COVERAGE=${COVERAGE:-0}
SEL_TESTS=${TESTS:-}
KNOWN=dv/known_failures.txt
RUN_TIMEOUT=${RUN_TIMEOUT:-900}
TEST_ROOT=${TEST_ROOT:-build/test}
DO_BUILD=${BUILD:-1}
BUILD_JOBS=${BUILD_JOBS:-$JOBS}

VFLAGS=(--binary --timing --assert --timescale 1ns/1ps +1364-2005ext+v --top-module hk_tb_top
        --x-assign unique --x-initial unique -O2 --output-split-cfuncs 400 -j "$BUILD_JOBS")
# The DPI-C bridge and the driver test program with the C driver (Verilator compiles them as
# C++ in the model's build; the program's thread needs -pthread).
DPI_SRCS=(dv/dpi/hk_drv_bridge.cpp dv/dpi/hk_drv_prog.c sw/hk_driver.c)
VFLAGS+=("${DPI_SRCS[@]}" -CFLAGS "-I$PWD/sw -I$PWD/dv/dpi -pthread" -LDFLAGS -pthread)
OBJ=obj
if [ "$COVERAGE" = 1 ]; then
  VFLAGS+=(--coverage-line --coverage-user)
  OBJ=obj_cov
fi

# Seconds between two `date +%s.%N` stamps, one decimal.
elapsed() {
  awk -v a="$1" -v b="$2" 'BEGIN { printf "%.1f", b - a }'
}

t_start=$(date +%s.%N)
build_fail=0

# Build both configurations at the same time; each log goes to $TEST_ROOT/<config>/build.log.
declare -A bpid
for cfg in $CONFIGS; do
  dir=$TEST_ROOT/$cfg
  mkdir -p "$dir"
  flist=dv/tb/hk_tb_${cfg}.f
  if [ ! -f "$flist" ]; then
    echo "BUILD-ERROR $cfg: no file list $flist"
    build_fail=1
    continue
  fi
  if [ "$DO_BUILD" = 0 ]; then
    if [ ! -x "$dir/$OBJ/hk_tb" ]; then
      echo "BUILD-ERROR $cfg: BUILD=0 but no testbench binary $dir/$OBJ/hk_tb"
      build_fail=1
    fi
    continue
  fi
  ( verilator "${VFLAGS[@]}" -f "$flist" -Mdir "$dir/$OBJ" -o hk_tb > "$dir/build.log" 2>&1 ) &
  bpid[$cfg]=$!
done
for cfg in "${!bpid[@]}"; do
  if ! wait "${bpid[$cfg]}"; then
    echo "BUILD-ERROR $cfg: see $TEST_ROOT/$cfg/build.log"
    grep -m 20 -E '%(Error|Warning)' "$TEST_ROOT/$cfg/build.log"
    build_fail=1
  elif grep -q '%Warning' "$TEST_ROOT/$cfg/build.log"; then
    echo "BUILD-WARNING $cfg: warnings in $TEST_ROOT/$cfg/build.log"
    grep -m 20 '%Warning' "$TEST_ROOT/$cfg/build.log"
    build_fail=1
  fi
done
t_built=$(date +%s.%N)
echo "build: $(elapsed "$t_start" "$t_built") s"

# known_failures.txt: "<config or *> <test> [seed=<n>] expect=<signature> <reason>" per line
# ("unit <unit> expect=<signature> <reason>" for a unit testbench), # starts a comment. The
# signature is how the listed failure shows: "timeout" (the runner's time-out), or an extended
# regular expression without spaces that must match a line of the run's log (for example
# "^HK_PERF_[a-z0-9_]*_util.*FAIL" written as "^HK_PERF.*_util.*FAIL"). A listed run that fails
# without its signature, or a line without one, is an ordinary failure.
is_known() {
  [ -f "$KNOWN" ] || return 1
  awk -v c="$1" -v t="$2" -v s="seed=$3" '$0 !~ /^[[:space:]]*(#|$)/ && ($1 == c || $1 == "*") &&
    $2 == t && ($3 !~ /^seed=/ || $3 == s) { found = 1 } END { exit found ? 0 : 1 }' "$KNOWN"
}

# The signature of the listed failure of <config> <test> <seed>: printed, empty if none.
known_sig() {
  awk -v c="$1" -v t="$2" -v s="seed=$3" '$0 !~ /^[[:space:]]*(#|$)/ && ($1 == c || $1 == "*") &&
    $2 == t && ($3 !~ /^seed=/ || $3 == s) {
      for (i = 3; i <= NF; i++) if ($i ~ /^expect=/) { print substr($i, 8); exit }
    }' "$KNOWN"
}

# A failed run shows its listed signature: $1 signature, $2 exit code, $3 log.
sig_matches() {
  local sig=$1 rc=$2 log=$3
  [ -n "$sig" ] || return 1
  if [ "$sig" = timeout ]; then
    [ "$rc" -eq 124 ]
  else
    grep -qE -- "$sig" "$log"
  fi
}

# One run: writes <log>.result with "PASS|FAIL <detail>" and prints one line.
run_one() {
  local cfg=$1 test=$2 seed=$3 log=$4
  local bin=$TEST_ROOT/$cfg/$OBJ/hk_tb
  local extra=()
  if [ "$COVERAGE" = 1 ]; then
    extra+=("+verilator+coverage+file+${log%.log}.dat")
  fi
  local t0 t1 rc status detail cycles secs rate
  t0=$(date +%s.%N)
  timeout "$RUN_TIMEOUT" "$bin" +HK_TEST="$test" +HK_SEED="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 +verilator+error+limit+100 "${RUN_ARGS[@]}" "${extra[@]}" > "$log" 2>&1
  rc=$?
  t1=$(date +%s.%N)
  cycles=$(sed -n 's/^HK_RESULT cycles \([0-9]*\).*/\1/p' "$log" | tail -n 1)
  cycles=${cycles:-0}
  secs=$(elapsed "$t0" "$t1")
  rate=$(awk -v c="$cycles" -v s="$secs" 'BEGIN { printf "%d", c / (s + 0.05) }')
  local line
  line=$(grep -E "^HK_TEST $test (PASSED|FAILED)" "$log" | tail -n 1)
  if [ $rc -eq 0 ] && [ "$line" = "HK_TEST $test PASSED" ] && \
     ! grep -q -E '%(Error|Fatal)' "$log"; then
    status=PASS
    detail=""
  else
    status=FAIL
    if [ $rc -eq 124 ]; then
      detail="timeout after ${RUN_TIMEOUT} s"
    elif [ -n "$line" ] && [ "$line" != "HK_TEST $test PASSED" ]; then
      detail=${line#HK_TEST $test }
    elif [ -z "$line" ]; then
      detail="no HK_TEST line (exit code $rc)"
    elif [ $rc -ne 0 ]; then
      detail="exit code $rc"
    else
      detail="%Error in log"
    fi
    first=$(grep -m 1 -E '%(Error|Fatal)' "$log" | cut -c 1-160)
    [ -n "$first" ] && detail="$detail; first: $first"
  fi
  if is_known "$cfg" "$test" "$seed"; then
    if [ $status = PASS ]; then
      status=KNOWN-PASS
      detail="listed in $KNOWN but passes"
    elif sig_matches "$(known_sig "$cfg" "$test" "$seed")" "$rc" "$log"; then
      status=KNOWN-FAIL
    else
      detail="listed in $KNOWN, but not with its expected signature: $detail"
    fi
  fi
  echo "$status $detail" > "$log.result"
  printf '%-10s %-14s %-20s seed %-3s %8s cycles %6s s %6s cycles/s  %s\n' \
    "$status" "$cfg" "$test" "$seed" "$cycles" "$secs" "$rate" "$detail"
}

# The last configuration (smartnic-main, the slower one) is scheduled first.
runs=()
if [ $build_fail -eq 0 ]; then
  for cfg in $(echo "$CONFIGS" | tr ' ' '\n' | tac); do
    find $TEST_ROOT/"$cfg" -maxdepth 1 \( -name '*.result' -o -name '*.dat' -o \
      \( -name '*.log' ! -name build.log \) \) -delete
    for entry in "${TEST_LIST[@]}"; do
      test=${entry%%:*}
      seeds=${entry#*:}
      only=""
      if [[ "$seeds" == *:* ]]; then
        only=${seeds#*:}
        seeds=${seeds%%:*}
      fi
      if [ -n "$SEL_TESTS" ] && ! [[ " $SEL_TESTS " == *" $test "* ]]; then
        continue
      fi
      if [ -n "$only" ] && ! [[ ",$only," == *",$cfg,"* ]]; then
        continue
      fi
      n_seeds=$(echo "$seeds" | tr ',' '\n' | wc -l)
      for seed in ${seeds//,/ }; do
        if [ "$n_seeds" -eq 1 ]; then
          log=$TEST_ROOT/$cfg/$test.log
        else
          log=$TEST_ROOT/$cfg/$test.seed$seed.log
        fi
        runs+=("$cfg $test $seed $log")
      done
    done
  done
fi

# One unit testbench: writes <log>.result and prints one line.
run_unit() {
  local unit=$1 log=$2
  local t0 t1 rc status detail line
  t0=$(date +%s.%N)
  timeout "$RUN_TIMEOUT" bash "dv/unit/$unit/run.sh" > "$log" 2>&1
  rc=$?
  t1=$(date +%s.%N)
  line=$(grep -E "^HK_UNIT $unit (PASSED|FAILED)" "$log" | tail -n 1)
  if [ $rc -eq 0 ] && [ "$line" = "HK_UNIT $unit PASSED" ]; then
    status=PASS
    detail=""
  else
    status=FAIL
    if [ $rc -eq 124 ]; then
      detail="timeout after ${RUN_TIMEOUT} s"
    elif [ -n "$line" ]; then
      detail=${line#HK_UNIT $unit }
    else
      detail="no HK_UNIT line (exit code $rc)"
    fi
  fi
  if is_known unit "$unit" 0; then
    if [ $status = PASS ]; then
      status=KNOWN-PASS
      detail="listed in $KNOWN but passes"
    elif sig_matches "$(known_sig unit "$unit" 0)" "$rc" "$log"; then
      status=KNOWN-FAIL
    else
      detail="listed in $KNOWN, but not with its expected signature: $detail"
    fi
  fi
  echo "$status $detail" > "$log.result"
  printf '%-10s %-14s %-20s %8s  %6s s  %s\n' "$status" unit "$unit" "" \
    "$(elapsed "$t0" "$t1")" "$detail"
}

SEL_UNITS=${UNITS:-}
unit_runs=()
if [ $build_fail -eq 0 ] && [ "$SEL_UNITS" != none ]; then
  mkdir -p build/unit
  for script in dv/unit/*/run.sh; do
    [ -f "$script" ] || continue
    unit=$(basename "$(dirname "$script")")
    if [ -n "$SEL_UNITS" ] && ! [[ " $SEL_UNITS " == *" $unit "* ]]; then
      continue
    fi
    rm -f "build/unit/$unit.log.result"
    unit_runs+=("$unit build/unit/$unit.log")
  done
fi

# Unit testbenches first (each builds its own model), then the top-level runs.
for u in "${unit_runs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  # shellcheck disable=SC2086
  run_unit $u &
done
for r in "${runs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  # shellcheck disable=SC2086
  run_one $r &
done
wait


n_pass=0
n_fail=0
n_known=0
n_known_pass=0
for u in "${unit_runs[@]}"; do
  read -r unit log <<< "$u"
  if [ ! -f "$log.result" ]; then
    n_fail=$((n_fail + 1))
    echo "FAIL       unit $unit: no result"
    continue
  fi
  case $(cut -d' ' -f1 "$log.result") in
    PASS) n_pass=$((n_pass + 1)) ;;
    KNOWN-PASS) n_pass=$((n_pass + 1)); n_known_pass=$((n_known_pass + 1)) ;;
    KNOWN-FAIL) n_known=$((n_known + 1)) ;;
    *) n_fail=$((n_fail + 1)) ;;
  esac
done
for r in "${runs[@]}"; do
  read -r cfg test seed log <<< "$r"
  if [ ! -f "$log.result" ]; then
    n_fail=$((n_fail + 1))
    echo "FAIL       $cfg $test seed $seed: no result"
    continue
  fi
  case $(cut -d' ' -f1 "$log.result") in
    PASS) n_pass=$((n_pass + 1)) ;;
    KNOWN-PASS) n_pass=$((n_pass + 1)); n_known_pass=$((n_known_pass + 1)) ;;
    KNOWN-FAIL) n_known=$((n_known + 1)) ;;
    *) n_fail=$((n_fail + 1)) ;;
  esac
done

if [ "$COVERAGE" = 1 ]; then
  for cfg in $CONFIGS; do
    dats=$(ls $TEST_ROOT/"$cfg"/*.dat 2> /dev/null | grep -v coverage.dat)
    if [ -n "$dats" ]; then
      # shellcheck disable=SC2086
      verilator_coverage --write $TEST_ROOT/"$cfg"/coverage.dat $dats
    fi
  done
fi

t_end=$(date +%s.%N)
echo "total: $(elapsed "$t_start" "$t_end") s for ${#runs[@]} runs and ${#unit_runs[@]} unit testbenches on $JOBS jobs"
echo "$n_known known failures (listed in $KNOWN), $n_known_pass listed but passing"
if [ $build_fail -ne 0 ]; then
  echo "build failed"
fi
if [ ${#runs[@]} -eq 0 ] && [ ${#unit_runs[@]} -eq 0 ] && [ $build_fail -eq 0 ]; then
  echo "no test selected"
  build_fail=1
fi
echo "$n_pass passed, $n_fail failed"
if [ $build_fail -ne 0 ] || [ $n_fail -ne 0 ]; then
  exit 1
fi
exit 0
