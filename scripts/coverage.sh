#!/usr/bin/env bash
# =============================================================================
# coverage.sh : line and branch coverage of the top-level tests
# =============================================================================
# Usage: scripts/coverage.sh OUTDIR
# Builds the top-level testbench under Verilator with line and branch
# coverage for the minimum and default builds, runs every top-level,
# self-trade, short-sale, hierarchy and mass-cancel test of those builds and summarizes
# the RTL's coverage against 90 percent. The maximum build adds no RTL lines and its long tests run only
# in make test.
# The build has every warning on. A warning in the testbench fails the run;
# those of the RTL are counted and listed in the build log. A failed
# assertion does not stop a test under Verilator, so a test whose log holds
# an error line is reported as failed, although its coverage still counts.
# The builds run side by side, and the tests of both builds share one pool
# in which the longest tests start first.
set -u
out=$1
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"
command -v verilator >/dev/null || { echo "missing tool: verilator"; exit 1; }
lists=${COVERAGE_LISTS:-dv/lists/top.list dv/lists/stp.list dv/lists/short_sale.list dv/lists/hierarchy.list dv/lists/hierarchy_race.list dv/lists/mass_cancel.list}
builds=${COVERAGE_BUILDS:-min default}
for list in $lists; do
  [ -f "$list" ] || { echo "FAIL: missing test list $list"; exit 1; }
done

# Tests that run longest under Verilator, started first
long_tests="mc_race pair_full mc_random mc_walk_time mc_stall_time random_hier random"

# Builds side by side
build_jobs=$(( jobs / $(echo $builds | wc -w) ))
[ "$build_jobs" -ge 1 ] || build_jobs=1
for build in $builds; do
  mkdir -p "$out/$build"
  verilator --binary --timing --assert -Wall -Wno-fatal \
    --coverage-line --coverage-user --top-module pbr_tb_top -Mdir "$out/$build/obj" -j "$build_jobs" -o tb \
    rtl/lint/verilator.vlt dv/lint.vlt \
    -f "rtl/pbr_$build.f" -f rtl/checkers.f -f dv/tb/top.f >"$out/$build/build.log" 2>&1 &
done
wait

status=0
ready=""
for build in $builds; do
  if [ ! -x "$out/$build/obj/tb" ]; then
    echo "FAIL: coverage build $build, see $out/$build/build.log"
    status=1
    continue
  fi
  warnings=$(grep -c '^%Warning' "$out/$build/build.log")
  tb_warnings=$(grep -c '^%Warning-[A-Z]*: dv/' "$out/$build/build.log")
  echo "coverage build $build: $warnings warnings, $tb_warnings in the testbench"
  if [ "$tb_warnings" -ne 0 ]; then
    grep '^%Warning-[A-Z]*: dv/' "$out/$build/build.log"
    status=1
  fi
  ready="$ready $build"
done

# One pool over both builds
awk -v builds="$ready" -v long="$long_tests" '
  BEGIN {
    n = split(builds, b, " "); for (i = 1; i <= n; i++) keep[b[i]] = 1
    n = split(long, l, " "); for (i = 1; i <= n; i++) rank[l[i]] = i
  }
  !/^#/ && NF && ($2 in keep) {
    base = $1; sub(/_(min|min_stp|max|layout|seed[0-9]+)$/, "", base)
    order = (base in rank) ? rank[base] : 100
    line = $1 " " $2 " " $6; for (i = 7; i <= NF; i++) line = line " " $i
    printf "%03d %s %s\n", order, ($2 == "default") ? 0 : 1, line
  }' $lists | sort -k1,1n -k2,2n | cut -d' ' -f3- |
  xargs -P "$jobs" -L 1 bash -c '
    name=$1 build=$2 seed=$3; shift 3
    dir="'"$out"'/$build"
    if timeout 1800 "$dir/obj/tb" +verilator+seed+"$seed" +verilator+error+limit+1000000 +verilator+coverage+file+"$dir/$name.dat" "$@" \
        >"$dir/$name.log" 2>&1 && grep -q "^TEST PASSED" "$dir/$name.log" \
        && ! grep -q "%Error" "$dir/$name.log"; then
      echo "ran $name ($build)"
    else
      echo "ran $name ($build) (test failed; its coverage still counts)"
    fi' _

python3 scripts/coverage_summary.py --exclusions dv/coverage/exclusions.txt \
  --report "$out/summary.txt" "$out"/*/*.dat || status=1
cat "$out/summary.txt"
exit $status
