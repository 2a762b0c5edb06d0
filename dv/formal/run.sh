#!/usr/bin/env bash
# Run the SymbiYosys tasks of every folder under dv/formal, then the same properties as
# concurrent SVA in Verilator through the folder's testbench.
# usage: run.sh BUILD_DIR [UNIT...]
# A task passes only when SymbiYosys reports PASS; FAIL, UNKNOWN, ERROR and a time-out fail.
# Tasks named long_* run only with FORMAL_LONG=1 (make formal-long, outside CI).
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
out=$(cd "$1" && pwd)
shift
cd "$root" || exit 1
if [ $# -gt 0 ]; then units=("$@"); else units=($(ls -d dv/formal/*/ | xargs -n1 basename)); fi

failed=0
for unit in "${units[@]}"; do
  dir=dv/formal/$unit
  for sby_file in "$dir"/*.sby; do
    job=$(basename "$sby_file" .sby)
    for task in $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$sby_file" | cut -d' ' -f1); do
      if [ "${task#long_}" != "$task" ] && [ "${FORMAL_LONG:-0}" != 1 ]; then
        echo "SKIP  formal $job/$task (outside CI, make formal-long)"
        continue
      fi
      if [ "${task#long_}" = "$task" ] && [ "${FORMAL_LONG:-0}" = 1 ]; then
        continue
      fi
      start=$(date +%s)
      (cd "$dir" && timeout "${FORMAL_TIMEOUT:-1800}" sby -f -d "$out/${job}_$task" "$job.sby" "$task") \
        >"$out/${job}_$task.log" 2>&1
      status=$(cat "$out/${job}_$task/status" 2>/dev/null | cut -d' ' -f1)
      if [ "$status" = PASS ]; then
        echo "PASS  formal $job/$task ($(($(date +%s) - start)) s)"
      else
        echo "FAIL  formal $job/$task (${status:-no status}, log $out/${job}_$task.log)"
        failed=1
      fi
    done
  done

  # the same properties in simulation, by the folder's testbench or else by the unit's own
  [ "${FORMAL_LONG:-0}" = 1 ] && continue
  if [ ! -f "$dir/tb.f" ]; then
    echo "NOTE  verilator $unit: the properties are the unit's concurrent assertions, run by make test-$unit"
    continue
  fi
  bench=$out/sim_$unit
  if verilator --binary --timing --assert -j "${VERILATOR_JOBS:-2}" -Wno-fatal -Wno-lint \
      -Wno-style --x-assign unique --x-initial unique -CFLAGS "-O1" --Mdir "$bench" \
      -o tb -Irtl --top-module "$(cat "$dir/top")" -f "$dir/tb.f" >"$out/sim_$unit.build.log" 2>&1 &&
    "$bench/tb" +verilator+rand+reset+2 +verilator+seed+7 >"$out/sim_$unit.log" 2>&1 &&
    grep -q "TEST PASSED" "$out/sim_$unit.log"; then
    echo "PASS  verilator $unit ($(grep -m1 -v '^-' "$out/sim_$unit.log"))"
  else
    echo "FAIL  verilator $unit (log $out/sim_$unit.log)"
    failed=1
  fi
done
[ $failed = 0 ]
