#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run the registered tests in parallel
# =============================================================================
# Usage: scripts/run_tests.sh SIM_RUN OUTDIR LIST...
# Each list line: name build tb_filelist top dut seed [plusargs...]
# A test named in dv/known_failures.list may fail without failing the run.
set -u
sim_run=$1 out=$2
shift 2
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"
known=dv/known_failures.list

lines=$(grep -hv '^\s*\(#\|$\)' "$@" | sort -u -k1,1)
[ -n "$lines" ] || { echo "no tests registered"; echo "0 passed, 1 failed"; exit 1; }

run_one() {
  set -- $1
  name=$1 build=$2 list=$3 top=$4 dut=$5 seed=$6
  shift 6
  start=$(date +%s)
  if "$sim_run" "$build" "$list" "$top" "$dut" "$seed" "$out/$name" "$@" >/dev/null 2>&1; then
    echo "PASS $name $(( $(date +%s) - start ))s" >"$out/$name.result"
  else
    echo "FAIL $name $(( $(date +%s) - start ))s" >"$out/$name.result"
  fi
}
export -f run_one
export sim_run out
rm -f "$out"/*.result
printf '%s\n' "$lines" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

passed=0 failed=0 known_failed=0
while read -r status name secs; do
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    grep -qx "$name" "$known" 2>/dev/null && echo "NOTE $name is listed as a known failure but passed"
  elif grep -qx "$name" "$known" 2>/dev/null; then
    known_failed=$((known_failed + 1))
    echo "KNOWN FAIL $name ($secs)"
  else
    failed=$((failed + 1))
    echo "FAIL $name ($secs), log $out/$name/sim.log"
  fi
done < <(cat "$out"/*.result | sort -k2)

expected=$(printf '%s\n' "$lines" | wc -l)
ran=$((passed + failed + known_failed))
if [ "$ran" -ne "$expected" ]; then
  echo "FAIL: $expected tests registered, $ran results"
  failed=$((failed + expected - ran))
fi
echo "known failures: $known_failed"
echo "$passed passed, $((failed + known_failed)) failed"
[ "$failed" -eq 0 ]
