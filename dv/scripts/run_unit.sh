#!/usr/bin/env bash
# Build one testbench directory with Verilator and run every line of its runs file.
# usage: run_unit.sh DIR BUILD_DIR [long]
# The runs are those of DIR/runs and the other runs_* lists beside it, or with "long" those of
# DIR/runs_long and the runs_long_* lists. RUN_ONLY, an extended regular expression, keeps the
# runs whose whole name it matches.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
dir=$(cd "$1" && pwd)
mkdir -p "$2"
out=$(cd "$2" && pwd)
runs="$out/runs.all"
if [ "${3:-}" = long ]; then
  cat "$dir"/runs_long* >"$runs"
else
  cat "$dir/runs" $(ls "$dir"/runs_* 2>/dev/null | grep -v '/runs_long') >"$runs"
fi
if [ -n "${RUN_ONLY:-}" ]; then
  awk -v re="^(${RUN_ONLY})\$" '$1 ~ re' "$runs" >"$runs.only"
  mv "$runs.only" "$runs"
  if [ ! -s "$runs" ]; then
    echo "$(basename "$dir"): no run matches $RUN_ONLY"
    exit 1
  fi
fi
cd "$root" || exit 1
name=$(basename "$dir")
top=$(cat "$dir/top")
known="$root/dv/known_failures.txt"
jobs=${VERILATOR_JOBS:-4}

mkdir -p "$out"
if ! verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique \
    -CFLAGS "-O1" --Mdir "$out/obj" -o "tb_$name" \
    -I"$root/rtl" -I"$root/dv/common" -I"$dir" \
    --top-module "$top" -f "$dir/tb.f" >"$out/build.log" 2>&1; then
  tail -n 40 "$out/build.log"
  echo "$name: build failed"
  echo "$name: 0 passed, 1 failed"
  exit 1
fi

# runs go RUN_JOBS at a time, each writing its exit code beside its log
run_one() {
  local run=$1
  shift
  (cd "$root" && timeout "${RUN_TIMEOUT:-900}" "$out/obj/tb_$name" +verilator+rand+reset+2 +verilator+seed+7 "$@") \
    >"$out/$run.log" 2>&1
  echo $? >"$out/$run.rc"
}

order=()
while read -r run args; do
  case "$run" in ''|'#'*) continue ;; esac
  order+=("$run")
  rm -f "$out/$run.rc"
  while [ "$(jobs -rp | wc -l)" -ge "${RUN_JOBS:-1}" ]; do wait -n; done
  # shellcheck disable=SC2086
  run_one "$run" $args &
done <"$runs"
wait

pass=0
fail=0
xfail=0
for run in "${order[@]}"; do
  log="$out/$run.log"
  rc=$(cat "$out/$run.rc" 2>/dev/null || echo 255)
  ok=0
  if [ "$rc" -eq 0 ] && grep -q "TEST PASSED" "$log"; then ok=1; fi
  is_known=0
  if [ -f "$known" ] && grep -qx "$name/$run" "$known"; then is_known=1; fi
  if [ $ok -eq 1 ] && [ $is_known -eq 1 ]; then
    echo "XPASS $name/$run (listed as a known failure; remove it from the list)"
    fail=$((fail + 1))
  elif [ $ok -eq 1 ]; then
    echo "PASS  $name/$run"
    pass=$((pass + 1))
  elif [ $is_known -eq 1 ]; then
    echo "KNOWN $name/$run (rc $rc, listed in the known-issues list)"
    xfail=$((xfail + 1))
  else
    echo "FAIL  $name/$run (rc $rc, log $log)"
    tail -n 15 "$log"
    fail=$((fail + 1))
  fi
done

[ $xfail -eq 0 ] || echo "$name: $xfail known failures, listed in the known-issues list"
echo "$name: $pass passed, $fail failed"
[ $fail -eq 0 ]
