#!/usr/bin/env bash
# =============================================================================
# model.sh : check the side link protocol models
# =============================================================================
# Usage: scripts/model.sh OUTDIR
set -u
out=$1
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-2}
mkdir -p "$out"

for tool in rumur cc timeout; do
  command -v $tool >/dev/null || { echo "FAIL: missing tool: $tool"; exit 1; }
done

# Each run is a name, a model and the constants it sets. The message model
# is checked in three runs, each with one kind of fault, to stay inside the
# time limit.
runs=(
  "messages_restart  model/side_link_messages.m CORE_RESETS=1 LINK_DOWNS=0 FLIT_FAULTS=0 ORDERS=3 REQUESTS=1"
  "messages_link     model/side_link_messages.m CORE_RESETS=0 LINK_DOWNS=1 FLIT_FAULTS=0 ORDERS=3 REQUESTS=1"
  "messages_flit     model/side_link_messages.m CORE_RESETS=0 LINK_DOWNS=0 FLIT_FAULTS=1 ORDERS=3 REQUESTS=1"
  "pipeline_account  model/side_link_pipeline.m LAST_WRITE_RAM=false"
  "pipeline_level    model/side_link_pipeline.m LAST_WRITE_RAM=true"
)

status=0
summary="$out/summary.txt"
printf "%-18s %-6s %12s %14s %8s\n" run result states rules seconds > "$summary"

for run in "${runs[@]}"; do
  read -r name model settings <<< "$run"
  [ -f "$model" ] || { echo "FAIL: missing model $model"; exit 1; }

  # constants of this run
  cp "$model" "$out/$name.m"
  for setting in $settings; do
    const=${setting%%=*}
    value=${setting#*=}
    sed -i -E "s/^(  $const +: )[^;]+;/\1$value;/" "$out/$name.m"
    if ! grep -q -E "^  $const +: $value;" "$out/$name.m"; then
      echo "FAIL: $name: no constant $const in $model"
      exit 1
    fi
  done

  # generate, compile, run
  if ! rumur --threads "$threads" --deadlock-detection off --output "$out/$name.c" "$out/$name.m" \
      > "$out/$name.gen.log" 2>&1; then
    cat "$out/$name.gen.log"
    echo "FAIL: $name: rumur did not generate the checker"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    cat "$out/$name.cc.log"
    echo "FAIL: $name: checker did not compile"
    status=1
    continue
  fi
  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))

  # A run passes only when it completes and reports no error.
  line=$(grep -E "^[[:space:]]*[0-9]+ states, [0-9]+ rules fired in" "$out/$name.log" | tail -1)
  states=$(echo "$line" | awk '{print $1}')
  rules=$(echo "$line" | awk '{print $3}')
  if [ $rc -eq 124 ]; then
    result=TIME
  elif [ $rc -ne 0 ] || ! grep -q "No error found" "$out/$name.log" || [ -z "$line" ]; then
    result=FAIL
  else
    result=pass
  fi
  printf "%-18s %-6s %12s %14s %8s\n" "$name" "$result" "${states:--}" "${rules:--}" "$seconds" >> "$summary"
  if [ "$result" != pass ]; then
    grep -A3 "error trace for" "$out/$name.log" | head -4
    echo "FAIL: $name ($result), log in $out/$name.log"
    status=1
  fi
done

cat "$summary"
exit $status
