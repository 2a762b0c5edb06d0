#!/usr/bin/env bash
# Run the SymbiYosys tasks of every folder under dv/formal, then the same properties as
# concurrent SVA in Verilator through the folder's testbench.
# usage: run.sh BUILD_DIR [UNIT | UNIT/TASK | UNIT/sim ...]
#        run.sh --list | --skipped
# A task passes only when SymbiYosys reports PASS; FAIL, UNKNOWN, ERROR and a time-out fail.
# Tasks named long_* run only with FORMAL_LONG=1 (make formal-long, outside CI). --list prints
# the items that a run without UNIT takes, one per line, so that make can run them as separate
# jobs, and --skipped names the long tasks left out.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 1
long=${FORMAL_LONG:-0}

# the tasks of one folder that this mode runs, then its simulation item
items() {
  local unit=$1 sby_file task
  for sby_file in dv/formal/"$unit"/*.sby; do
    for task in $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$sby_file" | cut -d' ' -f1); do
      if [ "${task#long_}" != "$task" ]; then
        [ "$long" = 1 ] && echo "$unit/$(basename "$sby_file" .sby).$task"
      else
        [ "$long" = 1 ] || echo "$unit/$(basename "$sby_file" .sby).$task"
      fi
    done
  done
  [ "$long" = 1 ] || echo "$unit/sim"
}

# the long tasks that a run without FORMAL_LONG leaves out
skipped() {
  local sby_file task
  for sby_file in dv/formal/"$1"/*.sby; do
    for task in $(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$sby_file" | cut -d' ' -f1 | grep '^long_'); do
      echo "SKIP  formal $(basename "$sby_file" .sby)/$task (outside CI, make formal-long)"
    done
  done
}

all_units() {
  ls -d dv/formal/*/ | xargs -n1 basename
}

case ${1:-} in
  --list)
    for unit in $(all_units); do items "$unit"; done
    exit 0 ;;
  --skipped)
    for unit in $(all_units); do skipped "$unit"; done
    exit 0 ;;
esac

mkdir -p "$1"
out=$(cd "$1" && pwd)
shift

run_task() {
  local unit=$1 job=$2 task=$3 dir=dv/formal/$1 start status
  start=$(date +%s)
  (cd "$dir" && timeout "${FORMAL_TIMEOUT:-1800}" sby -f -d "$out/${job}_$task" "$job.sby" "$task") \
    >"$out/${job}_$task.log" 2>&1
  status=$(cut -d' ' -f1 "$out/${job}_$task/status" 2>/dev/null)
  if [ "$status" = PASS ]; then
    echo "PASS  formal $job/$task ($(($(date +%s) - start)) s)"
  else
    echo "FAIL  formal $job/$task (${status:-no status}, log $out/${job}_$task.log)"
    return 1
  fi
}

# the same properties in simulation, by the folder's testbench or else by the unit's own
run_sim() {
  local unit=$1 dir=dv/formal/$1 bench=$out/sim_$1
  if [ ! -f "$dir/tb.f" ]; then
    echo "NOTE  verilator $unit: the properties are the unit's concurrent assertions, run by make test-$unit"
    return 0
  fi
  if verilator --binary --timing --assert -j "${VERILATOR_JOBS:-2}" -Wno-fatal -Wno-lint \
      -Wno-style --x-assign unique --x-initial unique -CFLAGS "-O1" --Mdir "$bench" \
      -o tb -Irtl --top-module "$(cat "$dir/top")" -f "$dir/tb.f" >"$out/sim_$unit.build.log" 2>&1 &&
    "$bench/tb" +verilator+rand+reset+2 +verilator+seed+7 >"$out/sim_$unit.log" 2>&1 &&
    grep -q "TEST PASSED" "$out/sim_$unit.log"; then
    echo "PASS  verilator $unit ($(grep -m1 -v '^-' "$out/sim_$unit.log"))"
  else
    echo "FAIL  verilator $unit (log $out/sim_$unit.log)"
    return 1
  fi
}

if [ $# -gt 0 ]; then args=("$@"); else args=($(all_units)); fi
failed=0
for arg in "${args[@]}"; do
  unit=${arg%%/*}
  if [ ! -d "dv/formal/$unit" ]; then
    echo "FAIL  formal $arg (no folder dv/formal/$unit)"
    failed=1
    continue
  fi
  if [ "$unit" = "$arg" ]; then list=$(items "$unit"); else list=$arg; fi
  for item in $list; do
    case ${item#*/} in
      sim) run_sim "$unit" || failed=1 ;;
      *.*)
        name=${item#*/}
        if [ ! -f "dv/formal/$unit/${name%%.*}.sby" ]; then
          echo "FAIL  formal $item (no such proof)"
          failed=1
          continue
        fi
        run_task "$unit" "${name%%.*}" "${name#*.}" || failed=1 ;;
      *)
        echo "FAIL  formal $item (not a task)"
        failed=1 ;;
    esac
  done
  [ "$long" != 1 ] && [ "$unit" = "$arg" ] && skipped "$unit"
done
[ $failed = 0 ]
