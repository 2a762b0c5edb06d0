#!/usr/bin/env bash
# Build one testbench directory with Verilator and run every line of its runs file.
# usage: run_unit.sh DIR BUILD_DIR [long]
# The runs are those of DIR/runs and the other runs_* lists beside it, or with "long" those of
# DIR/runs_long and the runs_long_* lists. RUN_ONLY, an extended regular expression, keeps the
# runs whose whole name it matches. RUN_SHORT_FIRST names a times file of an earlier build
# ("run seconds" per line) and orders the runs by it, shortest first and unknown runs last.
# RUN_FIRST then moves the runs it matches to the front, and
# RUN_STOP=1 runs one at a time and stops at the first failure. VERILATOR_EXTRA, split on
# spaces, is added to the Verilator command after the bench's own options. The verdict is also
# written to BUILD_DIR/status and the seconds of each run to BUILD_DIR/times.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
dir=$(cd "$1" && pwd)
mkdir -p "$2"
out=$(cd "$2" && pwd)
runs="$out/runs.all"
rm -f "$out/status"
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
    echo fail >"$out/status"
    exit 1
  fi
fi
if [ -n "${RUN_SHORT_FIRST:-}" ] && [ -f "$RUN_SHORT_FIRST" ]; then
  awk 'NR == FNR { seconds[$1] = $2; next }
    /^[[:space:]]*(#|$)/ { next }
    { print (($1 in seconds) ? seconds[$1] : 1e9), FNR, $0 }' "$RUN_SHORT_FIRST" "$runs" |
    sort -k1,1g -k2,2n | cut -d' ' -f3- >"$runs.short"
  mv "$runs.short" "$runs"
fi
if [ -n "${RUN_FIRST:-}" ]; then
  awk -v re="^(${RUN_FIRST})\$" '$1 ~ re { print; next } { rest[n++] = $0 } END { for (i = 0; i < n; i++) print rest[i] }' \
    "$runs" >"$runs.first"
  mv "$runs.first" "$runs"
fi
cd "$root" || exit 1
name=$(basename "$dir")
top=$(cat "$dir/top")
known="$root/dv/known_failures.txt"
jobs=${VERILATOR_JOBS:-4}

# The C++ objects go through ccache where it is installed. Paths below the tree are hashed
# relative to it, so the mutant copies of the tree hit the objects of the original build.
if [ -z "${OBJCACHE+x}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_BASEDIR=$root
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# extra options from the caller, after the bench's own
read -ra extra <<<"${VERILATOR_EXTRA:-}"

# Unit benches are built without the DFG optimizer, whose temporaries are renumbered by a
# one-line change. A bench with more than four rows in the mutant table is compiled in small files
# and functions, so that a mutant recompiles only the few files around its line. The others are
# compiled in four large files, because every small file loads the whole precompiled header
# (about half a second each), which made them up to three times slower to build. Their runs are
# short, so the slower model does not matter.
flags=()
case "$dir" in
  "$root"/dv/unit/*)
    rows=$(awk -F'\t' -v bench="dv/unit/$(basename "$dir")" '$1 ~ /^M/ && $9 == bench' \
      "$root/dv/mutants/mutants.tsv" 2>/dev/null | wc -l)
    if [ "$rows" -gt 4 ]; then
      flags=(--output-groups 0 --output-split 2000 --output-split-cfuncs 2000 -fno-dfg)
    else
      flags=(--output-groups 4 -fno-dfg)
    fi ;;
  "$root"/dv/top/*)
    # The test program's initial block becomes one coroutine of about 8 MB of C++, which GCC
    # took six minutes to compile at -O1 while the rest of the build had finished. Files over
    # 4 MB are compiled at -O0, which takes half a minute and gives the same logs. They include
    # the plain header, because the precompiled one was built at -O1 and GCC refuses it.
    mkdir -p "$out/obj"
    cat >"$out/obj/large_files.mk" <<'EOF'
LARGE_OBJS := $(patsubst %.cpp,%.o,$(shell find . -maxdepth 1 -name '*.cpp' -size +4M))
$(LARGE_OBJS): private CPPFLAGS += -O0
$(LARGE_OBJS): private VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)
EOF
    flags=(-MAKEFLAGS "--file=$out/obj/large_files.mk") ;;
esac

# paths are given relative to the tree, so that the model is the same in every copy of it
mkdir -p "$out"
build_start=$(date +%s)
if ! verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique "${flags[@]}" "${extra[@]}" \
    -CFLAGS "-O1" --Mdir "$out/obj" -o "tb_$name" \
    -Irtl -Idv/common -I"${dir#"$root"/}" \
    --top-module "$top" -f "$dir/tb.f" >"$out/build.log" 2>&1; then
  tail -n 40 "$out/build.log"
  echo "$name: build failed"
  echo "$name: 0 passed, 1 failed"
  echo fail >"$out/status"
  exit 1
fi
build_seconds=$(($(date +%s) - build_start))

# runs go RUN_JOBS at a time, each writing its exit code beside its log
run_one() {
  local run=$1 start
  shift
  start=$(date +%s%N)
  (cd "$root" && timeout "${RUN_TIMEOUT:-900}" "$out/obj/tb_$name" +verilator+rand+reset+2 +verilator+seed+7 "$@") \
    >"$out/$run.log" 2>&1
  echo $? >"$out/$run.rc"
  echo $((($(date +%s%N) - start) / 1000000)) >"$out/$run.ms"
}

# 1 passed, 0 failed, 2 known failure, 3 passed but listed as a known failure
verdict() {
  local run=$1 rc ok=0 is_known=0
  rc=$(cat "$out/$run.rc" 2>/dev/null || echo 255)
  if [ "$rc" -eq 0 ] && grep -q "TEST PASSED" "$out/$run.log"; then ok=1; fi
  if [ -f "$known" ] && grep -qx "$name/$run" "$known"; then is_known=1; fi
  echo $((ok + 2 * is_known))
}

stop=${RUN_STOP:-0}
order=()
stopped=0
while read -r run args; do
  case "$run" in ''|'#'*) continue ;; esac
  if [ "$stop" = 1 ] && [ ${#order[@]} -gt 0 ]; then
    wait
    case $(verdict "${order[-1]}") in
      0|3) stopped=1; break ;;
    esac
  fi
  order+=("$run")
  rm -f "$out/$run.rc" "$out/$run.ms"
  while [ "$(jobs -rp | wc -l)" -ge "${RUN_JOBS:-1}" ]; do wait -n; done
  # shellcheck disable=SC2086
  run_one "$run" $args &
done <"$runs"
wait

pass=0
fail=0
xfail=0
echo "$name: built in $build_seconds s"
: >"$out/times"
for run in "${order[@]}"; do
  log="$out/$run.log"
  rc=$(cat "$out/$run.rc" 2>/dev/null || echo 255)
  ms=$(cat "$out/$run.ms" 2>/dev/null || echo 0)
  seconds=$(printf '%d.%d' $((ms / 1000)) $((ms % 1000 / 100)))
  echo "$run $seconds" >>"$out/times"
  case $(verdict "$run") in
    3)
      echo "XPASS $name/$run ($seconds s, listed as a known failure; remove it from the list)"
      fail=$((fail + 1)) ;;
    1)
      echo "PASS  $name/$run ($seconds s)"
      pass=$((pass + 1)) ;;
    2)
      echo "KNOWN $name/$run ($seconds s, rc $rc, listed in the known-issues list)"
      xfail=$((xfail + 1)) ;;
    *)
      echo "FAIL  $name/$run ($seconds s, rc $rc, log $log)"
      tail -n 15 "$log"
      fail=$((fail + 1)) ;;
  esac
done

[ $xfail -eq 0 ] || echo "$name: $xfail known failures, listed in the known-issues list"
[ $stopped -eq 0 ] || echo "$name: stopped at the first failure, $(($(grep -cv '^[[:space:]]*\(#\|$\)' "$runs") - ${#order[@]})) runs not started"
echo "$name: $pass passed, $fail failed"
if [ $fail -eq 0 ]; then
  echo pass >"$out/status"
else
  echo fail >"$out/status"
fi
[ $fail -eq 0 ]
