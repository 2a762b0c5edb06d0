#!/usr/bin/env bash
# Synthesize one build with the OpenROAD flow and time its netlist at the slow corner.
# usage: syn/synth.sh BUILD OUT_DIR
set -euo pipefail
build=$1
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$2"
out=$(cd "$2" && pwd)
: "${FLOW_HOME:?FLOW_HOME is not set}"

cd "$out"
BUILD_NAME=$build make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  FLOW_VARIANT="$build" WORK_HOME="$out" NUM_CORES="${NUM_CORES:-2}" synth >synth.log 2>&1 \
  || { tail -n 30 synth.log; echo "synth: $build failed"; exit 1; }

netlist=$out/results/asap7/rdm_$build/$build/1_synth.v
[ -f "$netlist" ] || netlist=$out/results/asap7/rdm_$build/$build/1_2_yosys.v
[ -f "$netlist" ] || { echo "synth: no netlist for $build"; exit 1; }

libs=$(BUILD_NAME=$build make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  FLOW_VARIANT="$build" WORK_HOME="$out" print-WC_LIB_FILES | sed 's/^WC_LIB_FILES = //')
RDM_NETLIST=$netlist RDM_TOP=rdm_$build RDM_SDC=$root/syn/constraint.sdc RDM_LIBS=$libs \
  RDM_REPORT=$out/timing.rpt sta -no_init -exit "$root/syn/sta.tcl" >sta.log 2>&1 \
  || { tail -n 30 sta.log; echo "synth: timing of $build failed"; exit 1; }

python3 "$root/syn/summary.py" "$out/reports/asap7/rdm_$build/$build/synth_stat.txt" "$out/timing.rpt" \
  | tee "$out/summary.txt"
