#!/usr/bin/env bash
# Synthesize one build with the OpenROAD flow and time its netlist at the slow corner.
# usage: syn/synth.sh BUILD OUT_DIR [UNIT [NAME=VALUE ...]]
# With a unit, that module is the top, with the given parameters on top of its defaults.
# The gateway without a unit takes every unit of rdm_top, or those that SYNTH_UNITS lists.
set -euo pipefail
build=$1
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$2"
out=$(cd "$2" && pwd)
: "${FLOW_HOME:?FLOW_HOME is not set}"

# the gateway does not fit the machine whole, so each unit under rdm_top is its own top
# A unit still too large for one run is taken with its parts blackboxed, and each part once alone
# (a part may have parts of its own). Parts take their default parameters, which are those of the
# gateway. rdm_demap_sync keeps its small parts in place so that the paths between them are timed.
declare -A parts=(
  [rdm_mfilt]="rdm_mfilt_lane"
  [rdm_carrier]="rdm_carrier_ff rdm_carrier_fll rdm_carrier_track"
  [rdm_carrier_track]="rdm_carrier_track_rot"
  [rdm_eq]="rdm_eq_filter rdm_eq_update rdm_eq_error rdm_eq_uw"
  [rdm_eq_filter]="rdm_eq_filter_sym"
  [rdm_eq_update]="rdm_eq_update_tap"
  [rdm_demap]="rdm_demap_side rdm_demap_mer rdm_demap_llr"
  [rdm_demap_llr]="rdm_demap_metric"
  [rdm_demap_sync]="rdm_demap_sync_corr rdm_demap_sync_coh"
)

# cells and area of a unit with every instance of its parts, from their summaries
total() {
  local unit=$1 sum part count each
  sum=$(awk '$1 == "total" { print $2, $3 }' "$out/summary_$unit.txt" 2>/dev/null) || sum=""
  for part in ${parts[$unit]:-}; do
    [ -n "$sum" ] || break
    count=$(awk -v part="$part" '$1 ~ /^[0-9]+$/ && $3 == part { print $1; exit }' \
      "$out/reports/asap7/rdm_$build/$unit/synth_stat.txt")
    each=$(total "$part")
    [ -n "$count" ] && [ -n "$each" ] || { sum=""; break; }
    sum=$(echo "$sum $count $each" | awk '{ print $1 + $3 * $4, $2 + $3 * $5 }')
  done
  echo "$sum"
}

if [ "$build" = gateway ] && [ $# -eq 2 ]; then
  status=0
  tops=""
  synth_unit() {
    local unit=$1 part
    for part in ${parts[$unit]:-}; do
      synth_unit "$part"
    done
    SYNTH_BLACKBOXES="${parts[$unit]:-}" "$0" "$build" "$out" "$unit" >/dev/null \
      || { echo "synth: $unit failed"; status=1; }
    tops="$tops $unit"
  }
  # SYNTH_UNITS names the units to take, each with its parts, instead of every unit of rdm_top
  units=${SYNTH_UNITS:-$(sed -nE 's/^\s+(rdm_[a-z_0-9]+)\s+(#\(|u_[a-z_0-9]+\s*\().*/\1/p' "$root/rtl/rdm_top.sv" | sort -u)}
  for unit in $units; do
    synth_unit "$unit"
  done

  rm -f "$out/summary.txt"
  for top in $tops; do
    if [ -f "$out/summary_$top.txt" ]; then
      cat "$out/summary_$top.txt" >>"$out/summary.txt"
      awk -v top="$top" '$1 == top' "$out/summary_$top.txt"
    else
      echo "$top failed, see $out/synth_$top.log" | tee -a "$out/summary.txt"
    fi
  done
  for unit in "${!parts[@]}"; do
    sum=$(total "$unit")
    [ -n "$sum" ] && echo "$unit with" ${parts[$unit]}": cells and area um2 $sum" | tee -a "$out/summary.txt"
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
rm -f "summary_$top.txt"
results=$out/results/asap7/rdm_$build/$top
netlist=$results/1_2_yosys.v
# make judges an earlier netlist by file times, which a checkout or copy of older sources does not
# advance, so every run synthesizes again
rm -f "$results"/1_*
flow NUM_CORES="${NUM_CORES:-2}" "$netlist" >"synth_$top.log" 2>&1 \
  || { tail -n 30 "synth_$top.log"; echo "synth: $top of $build failed"; exit 1; }
[ -f "$netlist" ] || { echo "synth: no netlist for $top"; exit 1; }

# the netlist reader of OpenSTA takes no parameters on an instance, which a blackboxed part keeps
timed=$out/netlist_$top.v
cp "$netlist" "$timed"
for part in ${SYNTH_BLACKBOXES:-}; do
  awk -v part="$part" '
    skip && /^ *\) / { sub(/^ *\)/, "  " part); skip = 0; print; next }
    skip { next }
    $1 == part && $2 == "#(" { skip = 1; next }
    { print }' "$timed" >"$timed.tmp" && mv "$timed.tmp" "$timed"
done

libs=$(flow -s print-WC_LIB_FILES | sed 's/^WC_LIB_FILES[:=] *//')
RDM_NETLIST=$timed RDM_TOP=$top RDM_SDC=$root/syn/constraint.sdc RDM_LIBS=$libs \
  RDM_REPORT=$out/timing_$top.rpt sta -no_init -exit "$root/syn/sta.tcl" >"sta_$top.log" 2>&1 \
  || { tail -n 30 "sta_$top.log"; echo "synth: timing of $top failed"; exit 1; }

python3 "$root/syn/summary.py" "$out/reports/asap7/rdm_$build/$top/synth_stat.txt" \
  "$out/timing_$top.rpt" "$top" "$params" "$(grep -h 'Peak memory' "$out/logs/asap7/rdm_$build/$top/1_2_yosys.log" | tail -n 1)" \
  | tee "$out/summary_$top.txt"
