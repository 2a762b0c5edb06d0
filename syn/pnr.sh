#!/usr/bin/env bash
# Place and route one build, whole or one unit of it, with the OpenROAD flow.
# usage: syn/pnr.sh BUILD OUT_DIR TOP STAGE
# STAGE is finish (routed and reported) or place (timed after detailed placement).
set -euo pipefail
build=$1
top=$3
stage=$4
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$2"
out=$(cd "$2" && pwd)
: "${FLOW_HOME:?FLOW_HOME is not set}"

cd "$out"
rm -rf "logs/asap7/rdm_$build/$top" "reports/asap7/rdm_$build/$top" "results/asap7/rdm_$build/$top" \
  "objects/asap7/rdm_$build/$top"
status=0
BUILD_NAME=$build SYNTH_TOP=$top make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  FLOW_VARIANT="$top" WORK_HOME="$out" NUM_CORES="${NUM_CORES:-3}" \
  POST_DETAIL_PLACE_TCL="$root/syn/corners.tcl" POST_FINAL_REPORT_TCL="$root/syn/corners.tcl" \
  "$stage" >"pnr_$top.log" 2>&1 || status=$?
[ $status -eq 0 ] || tail -n 20 "pnr_$top.log"
exit $status
