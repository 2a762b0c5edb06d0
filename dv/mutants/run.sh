#!/usr/bin/env bash
# Apply every mutant of the table to its own copy of the tree and run its catching test.
# usage: run.sh BUILD_DIR
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$(mkdir -p "$1" && cd "$1" && pwd)
table="$root/dv/mutants/mutants.tsv"
known="$root/dv/known_failures.txt"
waivers="$root/dv/mutants/waivers.tsv"

if [ ! -f "$table" ]; then
  echo "mutants: no table"
  exit 1
fi

run_one() {
  local id=$1
  field() { awk -F'\t' -v id="$id" -v n="$1" '$1 == id { print $n }' "$table"; }
  local file line old new test
  file=$(field 3)
  line=$(field 4)
  old=$(field 7)
  new=$(field 8)
  test=$(field 9)
  local copy="$out/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$copy/"
  [ -d "$root/sw" ] && cp -r "$root/sw" "$copy/"
  # the recorded line, or the nearest line that still holds the same text
  line=$(awk -v want="$old" -v rec="$line" '
    { t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t) }
    t == want { d = NR - rec; if (d < 0) d = -d; if (best == "" || d < bd) { best = NR; bd = d } }
    END { print best }' "$copy/$file")
  if [ -z "$line" ]; then
    echo "STALE $id $file no longer holds: $old"
    return 2
  fi
  # keep the indentation and replace the text of the line
  LINE="$line" NEW="$new" perl -i -pe 'if ($. == $ENV{LINE}) { s/^(\s*).*$/$1$ENV{NEW}/ }' "$copy/$file"
  if VERILATOR_JOBS=1 RUN_TIMEOUT=600 "$copy/dv/scripts/run_unit.sh" "$copy/$test" "$copy/build" >"$copy/run.log" 2>&1; then
    echo "SURVIVED $id $file:$line '$old' -> '$new' ($test)"
    return 1
  fi
  if grep -q "build failed" "$copy/run.log"; then
    echo "NOBUILD $id $file:$line"
    return 3
  fi
  echo "KILLED $id $file:$line '$old' -> '$new' ($test)"
  return 0
}
export -f run_one
export out root table

grep '^M' "$table" | cut -f1 | xargs -n 1 -P "${MUTANT_JOBS:-$(nproc)}" bash -c 'run_one "$@"' _ >"$out/results.txt"

sort "$out/results.txt"
killed=$(grep -c '^KILLED' "$out/results.txt")
failed=0
while read -r verdict id rest; do
  case "$verdict" in
    KILLED) ;;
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
