#!/usr/bin/env bash
# Build testbenches with Verilator line and user coverage, run their CI runs, merge
# the databases and report line and branch coverage of rtl/*.sv against the exclusion list.
# usage: coverage.sh BUILD_DIR [TB_DIR...]
# Without TB_DIR every unit testbench and both top-level testbenches are taken. RUN_ONLY keeps
# the runs whose whole name it matches, as in run_unit.sh. The target is met only when every
# run passes or is a listed known failure, every passing run left its database, and the line
# and branch totals both reach 90 percent.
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

failed=0
rm -f "$out/dat.list"
for dir in "${dirs[@]}"; do
  dir=${dir%/}
  [ -f "$dir/runs" ] || continue
  name=$(basename "$dir")
  [ "${dir#dv/top/}" != "$dir" ] && name=top_$name
  bench=$out/$name
  mkdir -p "$bench/dat"
  rm -f "$bench"/dat/*.dat "$bench"/*.rc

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
    failed=1
    continue
  fi

  cat "$dir/runs" $(ls "$dir"/runs_* 2>/dev/null | grep -v '/runs_long') |
    grep -v '^[[:space:]]*\(#\|$\)' |
    awk -v re="^(${RUN_ONLY:-.*})\$" '$1 ~ re' >"$bench/runs.all"
  while read -r run args; do
    while [ "$(jobs -rp | wc -l)" -ge "${RUN_JOBS:-2}" ]; do wait -n; done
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
        failed=1
      elif [ -s "$bench/dat/$run.dat" ]; then
        echo "$bench/dat/$run.dat" >>"$out/dat.list"
      else
        echo "FAIL  $name/$run (no coverage database)"
        failed=1
      fi
    elif [ $is_known = 1 ]; then
      echo "KNOWN $name/$run (rc $rc, not counted)"
      rm -f "$bench/dat/$run.dat"
    else
      echo "FAIL  $name/$run (rc $rc, log $bench/$run.log)"
      failed=1
    fi
  done <"$bench/runs.all"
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
