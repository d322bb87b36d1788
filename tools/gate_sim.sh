#!/usr/bin/env bash
# =============================================================================
# gate_sim.sh : one netlist simulation under Poppy
# =============================================================================
# Usage: tools/gate_sim.sh BUILD NETLIST TB_FILELIST TOP SEED WORKDIR [PLUSARGS...]
# Runs from the repository root, from unknown state, with the platform's cell
# models and no timing checks. Passes as tools/sim.sh does.
set -u
build=$1 netlist=$2 tb_list=$3 top=$4 seed=$5 work=$6
shift 6
mkdir -p "$work"
log="$work/sim.log"
command -v poppy >/dev/null || { echo "FAIL: poppy not found" | tee "$log"; exit 2; }
[ -f "$netlist" ] || { echo "FAIL: no netlist $netlist" | tee "$log"; exit 2; }
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell

# Build defines, the packages, the netlist and the macro models
files="$work/netlist.f"
grep '^+define+' "rtl/pbr_$build.f" >"$files"
grep '_pkg\.sv$' rtl/pbr_files.f >>"$files"
echo "$netlist" >>"$files"
echo "-f syn/macro_models.f" >>"$files"
for model in "$cells"/asap7sc7p5t_*_RVT_*.v; do
  echo "-v $model" >>"$files"
done

timeout "${SIM_TIMEOUT:-3600}" poppy sim -nospecify -f "$files" -f "$tb_list" \
  --top "$top" --seed "$seed" "$@" >"$log" 2>&1
rc=$?
if [ $rc -eq 0 ] && grep -q '^TEST PASSED' "$log"; then
  echo "PASS: $top $* on $netlist"
  exit 0
fi
if [ $rc -eq 124 ]; then
  echo "TIMEOUT: wall clock, see $log"
  exit 4
fi
echo "FAIL: exit $rc, see $log"
exit 1
