#!/usr/bin/env bash
# Apply every mutant of the table to its own copy of the tree and run its catching test.
# usage: run.sh BUILD_DIR [UNIT_BUILD_DIR]
# A mutant runs only when its bench passes without it. The verdict of that bench is taken from
# UNIT_BUILD_DIR/<bench>/status when it is newer than every file of rtl/ and dv/, and is
# measured here otherwise. The runs named in the table go first and the others follow shortest
# first, by their times in that bench run. The first failing run kills the mutant; a survivor has
# passed every run of its bench.
# A survivor listed in equivalent.tsv passes only when a proof shows the mutated module
# equivalent to the original: the row's own eqy or shell script in eqy/, or else a generic eqy
# script. MUTANT_ONLY, an extended regular expression, keeps the rows whose whole id it matches,
# and only their benches are run without mutants.
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
units=${2:-}
table="$root/dv/mutants/mutants.tsv"
known="$root/dv/known_failures.txt"
waivers="$root/dv/mutants/waivers.tsv"
equivalent="$root/dv/mutants/equivalent.tsv"
jobs=${MUTANT_JOBS:-$(nproc)}

if [ ! -f "$table" ]; then
  echo "mutants: no table"
  exit 1
fi

# the rows of the table, or those that MUTANT_ONLY keeps
rows() {
  grep '^M' "$table" | awk -F'\t' -v re="^(${MUTANT_ONLY:-.*})\$" '$1 ~ re'
}

# the copies share the cache of the original tree
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export out root table equivalent

# benches without the mutants
baseline() {
  local test=$1 name
  name=$(basename "$test")
  VERILATOR_JOBS=1 "$root/dv/scripts/run_unit.sh" "$root/$test" "$out/base/$name" >"$out/base/$name.log" 2>&1
  rm -rf "$out/base/$name/obj"
}
export -f baseline

mkdir -p "$out/base"
benches=$(rows | cut -f9 | sort -u)
if [ -z "$benches" ]; then
  echo "mutants: no row matches ${MUTANT_ONLY:-the table}"
  exit 1
fi
need=()
for test in $benches; do
  name=$(basename "$test")
  status="$units/$name/status"
  if [ -n "$units" ] && [ -f "$status" ] && [ -z "$(find "$root/rtl" "$root/dv" -type f -newer "$status" -not -path '*/__pycache__/*' -print -quit)" ]; then
    mkdir -p "$out/base/$name"
    cp "$status" "$out/base/$name/status"
    [ -f "$units/$name/times" ] && cp "$units/$name/times" "$out/base/$name/times"
    # the bench time orders the mutants, longest first
    echo $(($(stat -c %Y "$status") - $(stat -c %Y "$units/$name/runs.all" 2>/dev/null || stat -c %Y "$status"))) \
      >"$out/base/$name/seconds"
  else
    need+=("$test")
  fi
done
if [ ${#need[@]} -gt 0 ]; then
  echo "mutants: running ${need[*]} without mutants first"
  printf '%s\n' "${need[@]}" | xargs -n 1 -P "$jobs" bash -c 'start=$(date +%s); baseline "$1"; echo $(($(date +%s) - start)) >"$out/base/$(basename "$1")/seconds"' _
fi

# eqy over the packages of the build and the one mutated module
prove_equivalent() {
  local file=$1 copy=$2 id=$3 module pkgs gold gate
  # a row with a script of its own is proved by it, against links to the two trees
  if [ -f "$root/dv/mutants/eqy/$id.eqy" ] || [ -f "$root/dv/mutants/eqy/$id.sh" ]; then
    mkdir -p "$copy/eqy"
    ln -s "$root" "$copy/eqy/gold"
    ln -s "$copy" "$copy/eqy/gate"
  fi
  if [ -f "$root/dv/mutants/eqy/$id.eqy" ]; then
    cp "$root/dv/mutants/eqy/$id.eqy" "$copy/eqy/proof.eqy"
    (cd "$copy/eqy" && eqy -f proof.eqy) && [ -f "$copy/eqy/proof/PASS" ]
    return
  fi
  # a shell script passes only by its exit code, and runs under a time limit
  if [ -f "$root/dv/mutants/eqy/$id.sh" ]; then
    (cd "$copy/eqy" && timeout "${MUTANT_PROOF_TIMEOUT:-1200}" bash "$root/dv/mutants/eqy/$id.sh")
    return
  fi
  module=$(basename "$file" .sv)
  pkgs=$(grep '_pkg\.sv$' "$root/rtl/gateway.f" | tr '\n' ' ')
  gold="$(for p in $pkgs; do printf '%s ' "$root/$p"; done)$root/$file"
  gate="$(for p in $pkgs; do printf '%s ' "$root/$p"; done)$copy/$file"
  mkdir -p "$copy/eqy"
  cat >"$copy/eqy/proof.eqy" <<EOF
[gold]
read_slang -D SYNTHESIS $gold --top $module
prep -top $module

[gate]
read_slang -D SYNTHESIS $gate --top $module
prep -top $module

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
EOF
  (cd "$copy/eqy" && eqy -f proof.eqy) && [ -f "$copy/eqy/proof/PASS" ]
}
export -f prove_equivalent

run_one() {
  local id=$1 start=$SECONDS
  field() { awk -F'\t' -v id="$id" -v n="$1" '$1 == id { print $n }' "$table"; }
  local file line old new test first name
  file=$(field 3)
  line=$(field 4)
  old=$(field 7)
  new=$(field 8)
  test=$(field 9)
  first=$(field 10)
  name=$(basename "$test")
  local copy="$out/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$copy/"
  [ -d "$root/sw" ] && cp -r "$root/sw" "$copy/"
  # the recorded line, or the nearest line that still holds the same text
  local recorded=$line
  line=$(awk -v want="$old" -v rec="$line" '
    { t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t) }
    t == want { d = NR - rec; if (d < 0) d = -d; if (best == "" || d < bd) { best = NR; bd = d } }
    END { print best }' "$copy/$file")
  if [ -z "$line" ]; then
    rm -rf "$copy"
    echo "STALE $id $file no longer holds: $old"
    return 2
  fi
  local moved=""
  [ "$line" = "$recorded" ] || moved=", recorded at line $recorded"
  # keep the indentation and replace the text of the line
  LINE="$line" NEW="$new" perl -i -pe 'if ($. == $ENV{LINE}) { s/^(\s*).*$/$1$ENV{NEW}/ }' "$copy/$file"
  # A row listed as equivalent is proved first, because no bench can kill an equivalent mutant.
  # Its bench runs only when the proof does not pass, to tell a killed row from a survivor.
  local proof="" proof_start proof_time=0 verdict=0
  if [ -f "$equivalent" ] && cut -f1 "$equivalent" | grep -qx "$id"; then
    proof=fail
    proof_start=$SECONDS
    if prove_equivalent "$file" "$copy" "$id" >"$copy/eqy.log" 2>&1; then proof=pass; fi
    proof_time=$((SECONDS - proof_start))
  fi
  # the build keeps the depth of the original tree below its root, so the cache paths match
  if [ "$proof" != pass ]; then
    RUN_SHORT_FIRST="$out/base/$name/times" RUN_FIRST="$first" RUN_STOP=1 VERILATOR_JOBS=1 RUN_TIMEOUT=600 \
      "$copy/dv/scripts/run_unit.sh" "$copy/$test" "$copy/build/unit/$name" >"$copy/run.log" 2>&1 || verdict=1
  fi
  # only the logs of the copy are kept, so the copies never fill the disk
  rm -rf "$copy/rtl" "$copy/dv" "$copy/sw" "$copy/build" "$copy/eqy"
  if [ "$proof" = pass ]; then
    echo "EQUIVALENT $id $file:$line '$old' -> '$new' (proved equivalent in $proof_time s, so $test cannot kill it, $((SECONDS - start)) s in all)"
    return 0
  fi
  if [ $verdict -eq 0 ]; then
    echo "SURVIVED $id $file:$line '$old' -> '$new' ($test$moved${proof:+, the proof of equivalence did not pass in $proof_time s}, $((SECONDS - start)) s)"
    return 1
  fi
  if grep -q "build failed" "$copy/run.log"; then
    echo "NOBUILD $id $file:$line"
    return 3
  fi
  local caught
  caught=$(awk '$1 == "FAIL" || $1 == "XPASS" { sub(/^[^\/]*\//, "", $2); print $2; exit }' "$copy/run.log")
  if [ -n "$first" ] && ! [[ "$caught" =~ ^($first)$ ]]; then
    echo "KILLED $id $file:$line '$old' -> '$new' ($test, run $caught, the table names $first$moved, $((SECONDS - start)) s)"
  else
    echo "KILLED $id $file:$line '$old' -> '$new' ($test, run $caught$moved, $((SECONDS - start)) s)"
  fi
  return 0
}
export -f run_one

: >"$out/results.txt"
ready=()
while read -r id test; do
  name=$(basename "$test")
  if [ "$(cat "$out/base/$name/status" 2>/dev/null)" = pass ]; then
    ready+=("$(cat "$out/base/$name/seconds" 2>/dev/null || echo 0) $id")
  else
    echo "UNTESTED $id ($test does not pass its own tests)" >>"$out/results.txt"
  fi
done < <(rows | cut -f1,9)

printf '%s\n' "${ready[@]}" | sort -k1,1nr -k2,2 | cut -d' ' -f2 \
  | xargs -r -n 1 -P "$jobs" bash -c 'run_one "$@"' _ >>"$out/results.txt"

sort "$out/results.txt"
killed=$(grep -c '^KILLED\|^EQUIVALENT' "$out/results.txt")
failed=0
while read -r verdict id rest; do
  case "$verdict" in
    KILLED | EQUIVALENT) ;;
    SURVIVED)
      if [ -f "$waivers" ] && cut -f1 "$waivers" | grep -qx "$id"; then
        echo "waived survivor $id: $(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waivers")"
      elif [ -f "$known" ] && grep -qx "mutant/$id" "$known"; then
        echo "known survivor $id (in the known-issues list)"
      else
        failed=$((failed + 1))
      fi ;;
    *) failed=$((failed + 1)) ;;
  esac
done <"$out/results.txt"
echo "mutants: $killed passed, $failed failed"
[ "$failed" -eq 0 ]
