#!/usr/bin/env bash
# =============================================================================
# eqcheck.sh : netlist against the RTL with eqcheck
# =============================================================================
# Usage: tools/eqcheck.sh BUILD NETLIST STAGES WORKDIR [BOX...]
# Runs from the repository root. STAGES is the folder that synthesis wrote
# beside the netlist. Each BOX module is a black box on both sides. Passes
# only when eqcheck exits 0, and leaves pass or fail in WORKDIR/status.
set -u
build=$1 netlist=$2 stages=$3 work=$4
shift 4
boxes=()
for box in "$@"; do
  boxes+=(--blackbox "$box")
done
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
for tool in gatesyn eqcheck; do
  command -v $tool >/dev/null || { echo "FAIL: $tool not found"; exit 2; }
done
for input in "$netlist" "$stages"; do
  [ -e "$input" ] || { echo "FAIL: no $input"; exit 2; }
done

# eqcheck refuses links and inputs in its own folder, so copies go one below
work=$(realpath -m "$work")
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"
libs=()
for group in AO INVBUF OA SIMPLE; do
  gunzip -c "$libdir"/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib.gz >"$work/in/${group}.lib"
  libs+=("in/${group}.lib")
done
cp "$libdir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib" "$work/in/SEQ.lib"
libs+=(in/SEQ.lib)
macro_libs=()
for macro in fakeregfile_64x64 fakeregfile_128x64; do
  cp "$libdir/$macro.lib" "$work/in/$macro.lib"
  libs+=("in/$macro.lib")
  macro_libs+=(--lib "$work/in/$macro.lib")
done

# Reference from the RTL, with the RAM wrapper on the macros as in synthesis
gatesyn ref --top pbr_top "${macro_libs[@]}" "${boxes[@]}" \
  -o "$work/in/ref.v" --findings "$work/in/findings.txt" \
  +define+PBR_RAM_MACROS -f "rtl/pbr_$build.f" >"$work/ref.log" 2>&1 ||
  { echo "FAIL: reference not written, see $work/ref.log"; exit 1; }

lib_list=$(printf "'%s', " "${libs[@]}")
cat >"$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: 'pbr_top'
verilog_design2_top: 'pbr_top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: ${EQ_THREADS:-4}
budget_wall_s: ${EQ_BUDGET_S:-3600}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

(cd "$work" && eqcheck --config job.yaml) >"$work/eqcheck.out" 2>&1
rc=$?
tail -5 "$work/eqcheck.out"
if [ $rc -eq 0 ]; then
  echo pass >"$work/status"
  echo "PASS: $netlist equals the RTL of build $build"
  exit 0
fi
echo fail >"$work/status"
echo "FAIL: eqcheck exit $rc, see $work/eqcheck.out"
exit 1
