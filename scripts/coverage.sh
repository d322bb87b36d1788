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
set -u
out=$1
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"
command -v verilator >/dev/null || { echo "missing tool: verilator"; exit 1; }
lists=${COVERAGE_LISTS:-dv/lists/top.list dv/lists/stp.list dv/lists/short_sale.list dv/lists/hierarchy.list dv/lists/hierarchy_race.list dv/lists/mass_cancel.list}
for list in $lists; do
  [ -f "$list" ] || { echo "FAIL: missing test list $list"; exit 1; }
done

status=0
for build in ${COVERAGE_BUILDS:-min default}; do
  obj="$out/$build/obj"
  mkdir -p "$out/$build"
  if ! verilator --binary --timing --assert -Wall -Wno-fatal \
      --coverage-line --coverage-user --top-module pbr_tb_top -Mdir "$obj" -j "$jobs" -o tb \
      rtl/lint/verilator.vlt dv/lint.vlt \
      -f "rtl/pbr_$build.f" -f rtl/checkers.f -f dv/tb/top.f >"$out/$build/build.log" 2>&1; then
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
  awk -v b="$build" '!/^#/ && NF && $2 == b' $lists |
    while read -r name _ _ _ _ seed plusargs; do
      echo "$name $seed $plusargs"
    done |
    xargs -P "$jobs" -L 1 bash -c '
      name=$1 seed=$2; shift 2
      if timeout 1800 "'"$obj"'/tb" +verilator+seed+"$seed" +verilator+error+limit+1000000 +verilator+coverage+file+"'"$out/$build"'/$name.dat" "$@" \
          >"'"$out/$build"'/$name.log" 2>&1 && grep -q "^TEST PASSED" "'"$out/$build"'/$name.log" \
          && ! grep -q "%Error" "'"$out/$build"'/$name.log"; then
        echo "ran $name"
      else
        echo "ran $name (test failed; its coverage still counts)"
      fi' _
done

python3 scripts/coverage_summary.py --exclusions dv/coverage/exclusions.txt \
  --report "$out/summary.txt" "$out"/*/*.dat || status=1
cat "$out/summary.txt"
exit $status
