#!/usr/bin/env bash
# =============================================================================
# sim.sh : one simulation run under Poppy
# =============================================================================
# Usage: tools/sim.sh BUILD TB_FILELIST TOP DUT SEED WORKDIR [PLUSARGS...]
# Runs from the repository root. Passes when Poppy exits 0 and the log holds
# a line starting with "TEST PASSED". Exit 3 means the sources did not build, exit 4 a wall-clock time-out.
set -u
build=$1 tb_list=$2 top=$3 dut=$4 seed=$5 work=$6
shift 6
mkdir -p "$work"
log="$work/sim.log"
command -v poppy >/dev/null || { echo "FAIL: poppy not found" | tee "$log"; exit 2; }
init_args=()
if [ "$dut" != "-" ]; then
  init_args=(--two-state="random:$seed" --two-state-module "$dut")
fi
timeout "${SIM_TIMEOUT:-900}" poppy sim -f "rtl/pbr_$build.f" -f rtl/checkers.f -f "$tb_list" \
  --top "$top" --seed "$seed" "${init_args[@]}" "$@" >"$log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
  exit 0
fi
if [ $rc -eq 124 ]; then
  echo "TIMEOUT: wall clock, see $log"
  exit 4
fi
if ! grep -q '^ *Time: ' "$log" && grep -Eq '^[^ ]+:[0-9]+: error:' "$log"; then
  echo "BUILD ERROR: see $log"
  exit 3
fi
echo "FAIL: exit $rc, see $log"
exit 1
