#!/usr/bin/env bash
# Hickory-AXI coverage report: merges the coverage data that `COVERAGE=1 dv/run_tests.sh` wrote
# for each configuration and prints line and branch coverage of the RTL files alone (the data
# also holds the testbench's), then the covergroup summary, and fails when RTL lines or
# branches are below 90 % (the requirements' figure). Files listed in dv/cov_waivers.txt (a
# path pattern and its reason per line) are left out of the figures and printed with their
# reasons. Missing data is a failure, not an empty report.
set -euo pipefail
cd "$(dirname "$0")/.."
out=build/coverage
mkdir -p "$out"
dats=$(ls build/test/*/coverage.dat 2> /dev/null || true)
if [ -z "$dats" ]; then
  echo "coverage: FAILED: no build/test/<config>/coverage.dat (run COVERAGE=1 dv/run_tests.sh)"
  exit 1
fi
# shellcheck disable=SC2086
verilator_coverage --write "$out/merged.dat" $dats
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat"
verilator_coverage --annotate "$out/annotated" "$out/merged.dat" > "$out/annotate.log"

# lcov records: SF:<file>, DA:<line>,<hits>, BRDA:<line>,<block>,<branch>,<hits>.
waivers=dv/cov_waivers.txt
[ -f "$waivers" ] || { echo "coverage: FAILED: no $waivers"; exit 1; }
{ grep -v -E '^[[:space:]]*(#|$)' "$waivers" || true; } | sed 's/^/coverage: waived: /'
awk -v limit=90 '
  FNR == NR { if ($0 !~ /^[[:space:]]*(#|$)/) w[++nw] = $1; next }
  /^SF:/ {
    f = substr($0, 4); sub(/^.*\/rtl\//, "rtl/", f); rtl = (f ~ /^rtl\//)
    for (i = 1; i <= nw; i++) if (index(f, w[i]) == 1) rtl = 0
    next
  }
  rtl && /^DA:/ { split(substr($0, 4), a, ","); lf++; if (a[2] > 0) lh++ }
  rtl && /^BRDA:/ { split(substr($0, 6), a, ","); bf++; if (a[4] != "-" && a[4] > 0) bh++ }
  END {
    if (lf == 0) { print "coverage: FAILED: no RTL line records in the data"; exit 1 }
    if (bf == 0) { print "coverage: FAILED: no RTL branch records in the data"; exit 1 }
    lp = 100.0 * lh / lf; bp = 100.0 * bh / bf
    printf "coverage: RTL lines    %d of %d (%.1f%%, limit %d%%)\n", lh, lf, lp, limit
    printf "coverage: RTL branches %d of %d (%.1f%%, limit %d%%)\n", bh, bf, bp, limit
    if (lp < limit || bp < limit) { print "coverage: FAILED: below the limit"; exit 1 }
  }' "$waivers" "$out/merged.info"
grep -i -E "covergroup|user" "$out/annotate.log" || true
echo "coverage: annotated sources in $out/annotated, lcov data in $out/merged.info"
