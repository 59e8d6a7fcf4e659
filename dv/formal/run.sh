#!/usr/bin/env bash
# Hickory-AXI formal proofs (make formal): SymbiYosys on the small control blocks, each with
# its bound checker from dv/assertions read with -D FORMAL (the same properties that the
# Verilator tests run as concurrent assertions) and a harness in dv/formal that states the
# inputs' contract. Engine: abc pdr (an unbounded proof). Prints "FORMAL <proof> PASS|FAIL|..."
# per proof and "N proved, N not proved"; exits 1 unless every proof ends in PASS (a failed,
# undecided or crashed proof, or a missing tool, fails). Work folders in build/formal/<proof>.
# Environment: PROOFS (names, default all), JOBS (default 2).
set -u
cd "$(dirname "$0")/../.."
command -v sby >/dev/null 2>&1 || { echo "FORMAL: FAILED: sby not found"; exit 1; }
command -v yosys-abc >/dev/null 2>&1 || { echo "FORMAL: FAILED: yosys-abc not found"; exit 1; }

# Proof list: name, top module, parameters ("P=V,..." or -), RTL files, checker files.
PROOF_LIST=(
  "rr_arb_4|hk_rr_arb_fv|N=4|rtl/common/hk_rr_arb.v|dv/assertions/hk_rr_arb_chk.sv"
  "rr_arb_3|hk_rr_arb_fv|N=3|rtl/common/hk_rr_arb.v|dv/assertions/hk_rr_arb_chk.sv"
  "rr_arb_9|hk_rr_arb_fv|N=9|rtl/common/hk_rr_arb.v|dv/assertions/hk_rr_arb_chk.sv"
  "fifo_sync_4|hk_fifo_sync_fv|DEPTH=4|rtl/common/hk_fifo_sync.v|dv/assertions/hk_stream_chk.sv dv/assertions/hk_fifo_sync_chk.sv"
  "fifo_sync_3|hk_fifo_sync_fv|DEPTH=3|rtl/common/hk_fifo_sync.v|dv/assertions/hk_stream_chk.sv dv/assertions/hk_fifo_sync_chk.sv"
  "reg_slice|hk_reg_slice_fv|-|rtl/common/hk_reg_slice.v|dv/assertions/hk_stream_chk.sv dv/assertions/hk_reg_slice_chk.sv"
  "arb_prio_9|hk_arb_prio_fv|NUM_MGR=9|rtl/arb/hk_arb_prio.v|dv/assertions/hk_arb_prio_chk.sv"
  "rr_pick_9|hk_rr_pick_fv|N=9|rtl/common/hk_rr_pick.v|dv/assertions/hk_rr_pick_chk.sv"
)
SEL=${PROOFS:-}
JOBS=${JOBS:-2}
OUT=build/formal
mkdir -p "$OUT"

prove() {
  local name=$1 top=$2 params=$3 rtl=$4 chk=$5
  local dir=$OUT/$name
  local pargs=""
  if [ "$params" != "-" ]; then
    for pv in ${params//,/ }; do pargs="$pargs -G ${pv}"; done
  fi
  local files=""
  for f in $rtl $chk dv/formal/${top}.sv; do files="$files $PWD/$f"; done
  mkdir -p "$dir"
  cat > "$dir/$name.sby" <<SBY
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I $PWD/rtl/include $files --top $top $pargs
prep -top $top

SBY
  local status
  if timeout 600 sby -f -d "$dir/work" "$dir/$name.sby" > "$dir/sby.log" 2>&1; then
    status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir/sby.log" | tail -n 1)
  else
    status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$dir/sby.log" | tail -n 1)
    status=${status:-ERROR}
  fi
  echo "${status:-ERROR}" > "$dir/result"
  echo "FORMAL $name ${status:-ERROR} ($dir/sby.log)"
}

for entry in "${PROOF_LIST[@]}"; do
  IFS='|' read -r name top params rtl chk <<< "$entry"
  if [ -n "$SEL" ] && ! [[ " $SEL " == *" $name "* ]]; then continue; fi
  rm -f "$OUT/$name/result"
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
  prove "$name" "$top" "$params" "$rtl" "$chk" &
done
wait

n_pass=0
n_fail=0
for entry in "${PROOF_LIST[@]}"; do
  IFS='|' read -r name _ <<< "$entry"
  if [ -n "$SEL" ] && ! [[ " $SEL " == *" $name "* ]]; then continue; fi
  if [ "$(cat "$OUT/$name/result" 2>/dev/null)" = PASS ]; then
    n_pass=$((n_pass + 1))
  else
    n_fail=$((n_fail + 1))
  fi
done
echo "$n_pass proved, $n_fail not proved"
[ "$n_fail" -eq 0 ] && [ "$n_pass" -gt 0 ]
