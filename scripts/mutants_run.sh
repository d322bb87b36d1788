#!/usr/bin/env bash
# =============================================================================
# mutants_run.sh : apply each drawn fault to a copy and run its test
# =============================================================================
# Usage: scripts/mutants_run.sh SIM_RUN OUTDIR
# A mutant is killed when its test fails in simulation, the testbench's cycle
# watchdog included. A build error, a wall-clock time-out or a row whose old
# text is not at its line is no kill and fails the run. ROWS, a list of row
# ids separated by spaces, runs only those rows.
set -u
sim_run=$1 out=$2
table=dv/mutants/mutants.tsv
waivers=dv/mutants/waivers.tsv
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"
[ -f "$table" ] || { echo "missing $table"; exit 1; }
rows='^[^#]'
[ -n "${ROWS:-}" ] && rows="^($(echo $ROWS | tr ' ' '|'))"$'\t'

run_one() {
  IFS=$'\t' read -r id file line kind op old new test <<<"$1"
  dir="$out/$id"
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv tools "$dir"/
  # A row whose old text is not at its own line is not run and fails the run.
  # The relocate mode of scripts/mutants_draw.py updates such a row.
  python3 - "$dir/$file" "$line" "$old" "$new" <<'PY' || { echo "$id moved old-text-not-at-$file:$line" >"$out/$id.result"; return; }
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split("\n")
except OSError:
    sys.exit(1)
if number < 1 or number > len(lines) or lines[number - 1] != old or old == new:
    sys.exit(1)
lines[number - 1] = new
open(path, "w").write("\n".join(lines))
PY
  # The named test list runs in order until one of its tests fails. A known
  # failure fails without the fault too, so it is left out.
  specs=$(grep -hv '^\s*\(#\|$\)' "dv/lists/${test#list:}.list" 2>/dev/null |
          awk 'NR == FNR { known[$1] = 1; next } !($1 in known)' dv/known_failures.list -)
  [ -n "$specs" ] || { echo "$id untested no-list-$test" >"$out/$id.result"; return; }
  verdict=survived catcher=$test
  while read -r name build list top dut seed plusargs; do
    rc=$(cd "$dir" && { "$sim_run" "$build" "$list" "$top" "$dut" "$seed" "work_$name" $plusargs \
          >/dev/null 2>&1; echo $?; })
    case $rc in
      0) ;;
      1) verdict=killed catcher=$name; break ;;
      3) verdict=nobuild catcher=$name; break ;;
      *) verdict=timeout catcher=$name; break ;;
    esac
  done <<<"$specs"
  rm -rf "$dir"/rtl "$dir"/dv "$dir"/tools
  echo "$id $verdict $catcher" >"$out/$id.result"
}
export -f run_one
export out sim_run

rm -f "$out"/*.result
grep -E "$rows" "$table" | tr '\n' '\0' | xargs -0 -P "$jobs" -I{} bash -c 'run_one "$1"' _ {}

killed=0 survived=0 waived=0 other=0
for result in "$out"/*.result; do
  [ -f "$result" ] || continue
  read -r id status test <"$result"
  case $status in
    killed) killed=$((killed + 1)) ;;
    survived)
      if grep -q "^$id	" "$waivers" 2>/dev/null; then
        waived=$((waived + 1)); echo "WAIVED $id ($test)"
      else
        survived=$((survived + 1)); echo "SURVIVED $id ($test)"
      fi ;;
    *) other=$((other + 1)); echo "NOT RUN $id: $status $test" ;;
  esac
done
expected=$(grep -Ec "$rows" "$table")
missing=$((expected - killed - survived - waived - other))
if [ "$missing" -ne 0 ]; then
  echo "NOT RUN: $missing rows of $table gave no result"
  other=$((other + missing))
fi
echo "mutants: $killed killed, $survived survived, $waived waived, $other not run"
[ "$survived" -eq 0 ] && [ "$other" -eq 0 ] && [ "$waived" -le 2 ]
