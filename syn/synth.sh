#!/usr/bin/env bash
# Synthesize one build with the OpenROAD flow and time its netlist at the slow corner.
# usage: syn/synth.sh BUILD OUT_DIR [UNIT [NAME=VALUE ...]]
# With a unit, that module is the top, with the given parameters on top of its defaults.
set -euo pipefail
build=$1
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$2"
out=$(cd "$2" && pwd)
: "${FLOW_HOME:?FLOW_HOME is not set}"

# the gateway does not fit the machine whole, so each unit under rdm_top is its own top
if [ "$build" = gateway ] && [ $# -eq 2 ]; then
  status=0
  units=$(sed -nE 's/^\s+(rdm_[a-z_0-9]+)\s+(#\(|u_[a-z_0-9]+\s*\().*/\1/p' "$root/rtl/rdm_top.sv" | sort -u)
  for unit in $units; do
    "$0" "$build" "$out" "$unit" >/dev/null || { echo "synth: $unit failed"; status=1; }
  done
  cat "$out"/summary_rdm_*.txt > "$out/summary.txt"
  for unit in $units; do
    awk -v top="$unit" '$1 == top' "$out/summary_$unit.txt" 2>/dev/null || true
  done
  exit $status
fi

top=${3:-rdm_$build}
params=""
for p in "${@:4}"; do params="$params ${p%%=*} ${p#*=}"; done

flow() {
  BUILD_NAME=$build SYNTH_TOP=$top SYNTH_PARAMS="$params" make -f "$FLOW_HOME/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" FLOW_VARIANT="$top" WORK_HOME="$out" "$@"
}

cd "$out"
flow NUM_CORES="${NUM_CORES:-2}" synth >"synth_$top.log" 2>&1 \
  || { tail -n 30 "synth_$top.log"; echo "synth: $top of $build failed"; exit 1; }

results=$out/results/asap7/rdm_$build/$top
netlist=$results/1_2_yosys.v
[ -f "$netlist" ] || { echo "synth: no netlist for $top"; exit 1; }

libs=$(flow -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES[:=] *//')
RDM_NETLIST=$netlist RDM_TOP=$top RDM_SDC=$root/syn/constraint.sdc RDM_LIBS=$libs \
  RDM_REPORT=$out/timing_$top.rpt sta -no_init -exit "$root/syn/sta.tcl" >"sta_$top.log" 2>&1 \
  || { tail -n 30 "sta_$top.log"; echo "synth: timing of $top failed"; exit 1; }

python3 "$root/syn/summary.py" "$out/reports/asap7/rdm_$build/$top/synth_stat.txt" \
  "$out/timing_$top.rpt" "$top" "$params" "$(grep -h 'Peak memory' "$out/logs/asap7/rdm_$build/$top/1_2_yosys.log" | tail -n 1)" \
  | tee "$out/summary_$top.txt"
