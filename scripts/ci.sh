#!/usr/bin/env bash
# =============================================================================
# ci.sh : CI stages, coverage beside the others
# =============================================================================
# Usage: scripts/ci.sh OUTDIR
# Coverage runs beside the chain of lint, elaboration, tests, proofs and
# deliberate test bugs, each side with half the cores, because the coverage
# run is bound by its longest Verilator tests rather than by its job count.
# Each stage's output goes to its own log, which is printed whole when the
# stage ends, with the stage's wall time.
set -u
out=$1
cores=$(nproc)
half=$(( cores / 2 ))
[ "$half" -ge 1 ] || half=1
mkdir -p "$out"
rm -f "$out"/*.status

stage() {
  local name=$1
  local start
  start=$(date +%s)
  if JOBS=$half make --no-print-directory "$name" >"$out/$name.log" 2>&1; then
    echo "pass $(( $(date +%s) - start ))" >"$out/$name.status"
  else
    echo "FAIL $(( $(date +%s) - start ))" >"$out/$name.status"
  fi
  {
    echo "=== $name: $(cut -d' ' -f1 "$out/$name.status"), $(cut -d' ' -f2 "$out/$name.status") s"
    cat "$out/$name.log"
  } >"$out/$name.report"
  flock "$out/.print" cat "$out/$name.report"
}

stage coverage &
for name in lint elab test formal mutants; do
  stage "$name"
done
wait

# Stage summary
passed=0 failed=0
echo "=== stage times"
for name in lint elab test coverage formal mutants; do
  if [ -f "$out/$name.status" ]; then
    read -r result secs <"$out/$name.status"
  else
    result=FAIL secs=0
  fi
  printf '%-9s %-4s %5d s\n' "$name" "$result" "$secs"
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "stages: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
