#!/usr/bin/env bash
# Build testbenches with Verilator line and user coverage, run their CI runs, merge
# the databases and report line and branch coverage of rtl/*.sv against the exclusion list.
# usage: coverage.sh BUILD_DIR [TB_DIR...]
# Without TB_DIR every unit testbench and both top-level testbenches are taken. With TB_DIR only
# those are built and run again, and the other benches' results in BUILD_DIR are merged as they
# are, each named with the tree it was measured on; a bench without a result fails. The top-level
# benches go one after the other, TOP_JOBS runs at a time, beside the unit benches, which go
# RUN_JOBS runs at a time. RUN_ONLY keeps the runs whose whole name it matches, as in
# run_unit.sh. The target is met only when every bench built, every run passes or is a listed
# known failure, every passing run left its database, the line and branch totals both reach
# 90 percent, and every bin is hit or listed.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
mkdir -p "$1"
out=$(cd "$1" && pwd)
shift
cd "$root" || exit 1
target=90
jobs=${VERILATOR_JOBS:-2}
known=dv/known_failures.txt
if [ $# -gt 0 ]; then
  dirs=("$@")
else
  dirs=($(ls -d dv/unit/*/ | sed 's:/$::') dv/top/gateway dv/top/telemetry)
fi

if [ -z "${OBJCACHE+x}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$out/ccache}
  export CCACHE_BASEDIR=$root
fi

# the files of a list, its nested lists expanded
expand_list() {
  local line
  while read -r line; do
    case $line in
      -f\ *) expand_list "${line#-f }" ;;
      *.sv) echo "$line" ;;
    esac
  done <"$1"
}

# build one bench, run its lists and keep the databases of its passing runs in its dat.list
run_bench() {
  local dir=${1%/} jobs_here=$2 name bench flat points file host run args rc is_known
  name=$(basename "$dir")
  [ "${dir#dv/top/}" != "$dir" ] && name=top_$name
  bench=$out/$name
  mkdir -p "$bench/dat"
  rm -f "$bench"/dat/*.dat "$bench"/*.rc "$bench/dat.list" "$bench/failed" "$bench/tree"

  # cover points bound into the RTL modules that the bench compiles
  flat=$(expand_list "$dir/tb.f")
  points=()
  for file in dv/coverage/rdm_cov_*.sv; do
    host=$(awk '/^bind /{print $2; exit}' "$file")
    grep -qx "rtl/$host.sv" <<<"$flat" && points+=("$file")
  done

  # Same options as the test runs, with coverage on the design only. Expression coverage is left
  # out because it multiplies the compile time of the top-level benches, and under it the
  # carrier bench's wrapper runs fail while they pass with line coverage.
  if ! verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique \
      --coverage-line --coverage-user \
      -CFLAGS "-O1" --Mdir "$bench/obj" -o "tb_$name" \
      -Irtl -Idv/common -I"$dir" \
      --top-module "$(cat "$dir/top")" dv/coverage/tb.vlt -f "$dir/tb.f" "${points[@]}" \
      >"$bench/build.log" 2>&1; then
    tail -n 20 "$bench/build.log"
    echo "FAIL  $name: build failed"
    echo build >"$bench/failed"
    return
  fi

  cat "$dir/runs" $(ls "$dir"/runs_* 2>/dev/null | grep -v '/runs_long') |
    grep -v '^[[:space:]]*\(#\|$\)' |
    awk -v re="^(${RUN_ONLY:-.*})\$" '$1 ~ re' >"$bench/runs.all"
  while read -r run args; do
    while [ "$(jobs -rp | wc -l)" -ge "$jobs_here" ]; do wait -n; done
    # shellcheck disable=SC2086
    (timeout "${RUN_TIMEOUT:-1800}" "$bench/obj/tb_$name" +verilator+rand+reset+2 \
      +verilator+seed+7 +verilator+coverage+file+"$bench/dat/$run.dat" $args \
      >"$bench/$run.log" 2>&1; echo $? >"$bench/$run.rc") &
  done <"$bench/runs.all"
  wait

  # verdicts as in run_unit.sh; a known failure adds no database
  while read -r run args; do
    rc=$(cat "$bench/$run.rc" 2>/dev/null || echo 255)
    is_known=0
    grep -qx "${name#top_}/$run" "$known" 2>/dev/null && is_known=1
    if [ "$rc" -eq 0 ] && grep -q "TEST PASSED" "$bench/$run.log"; then
      if [ $is_known = 1 ]; then
        echo "XPASS $name/$run (listed as a known failure)"
        echo run >>"$bench/failed"
      elif [ -s "$bench/dat/$run.dat" ]; then
        echo "$bench/dat/$run.dat" >>"$bench/dat.list"
      else
        echo "FAIL  $name/$run (no coverage database)"
        echo run >>"$bench/failed"
      fi
    elif [ $is_known = 1 ]; then
      echo "KNOWN $name/$run (rc $rc, not counted)"
      rm -f "$bench/dat/$run.dat"
    else
      echo "FAIL  $name/$run (rc $rc, log $bench/$run.log)"
      echo run >>"$bench/failed"
    fi
  done <"$bench/runs.all"
  echo "$tree" >"$bench/tree"
}

failed=0
tree=$(git describe --always --dirty 2>/dev/null || echo unknown)
units=()
tops=()
for dir in "${dirs[@]}"; do
  [ -f "${dir%/}/runs" ] || continue
  case $dir in
    dv/top/*) tops+=("$dir") ;;
    *) units+=("$dir") ;;
  esac
done
(for dir in "${tops[@]}"; do run_bench "$dir" "${TOP_JOBS:-2}"; done) &
(for dir in "${units[@]}"; do run_bench "$dir" "${RUN_JOBS:-2}"; done) &
wait

# every bench with runs is merged, also those not run by this call
rm -f "$out/dat.list"
for dir in $(ls -d dv/unit/*/ | sed 's:/$::') dv/top/gateway dv/top/telemetry; do
  [ -f "$dir/runs" ] || continue
  name=$(basename "$dir")
  [ "${dir#dv/top/}" != "$dir" ] && name=top_$name
  if [ ! -f "$out/$name/tree" ]; then
    echo "FAIL  $name: no result in $out"
    failed=1
    continue
  fi
  echo "bench $name measured on $(cat "$out/$name/tree")"
  [ -f "$out/$name/failed" ] && failed=1
  [ -f "$out/$name/dat.list" ] && cat "$out/$name/dat.list" >>"$out/dat.list"
done
if [ ! -s "$out/dat.list" ]; then
  echo "coverage: no database"
  echo fail >"$out/status"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" $(cat "$out/dat.list") &&
  verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || failed=1
if ! python3 dv/coverage/report.py "$out/merged.dat" "$out/merged.info" dv/coverage/exclusions.tsv "$target" \
    >"$out/report.txt"; then
  failed=1
fi
cat "$out/report.txt"
rm -f "$out/dat.list"
if [ $failed = 0 ]; then
  echo pass >"$out/status"
else
  echo "coverage: target not met"
  echo fail >"$out/status"
fi
[ $failed = 0 ]
