#!/usr/bin/env bash
# Draw mutant lines for one unit and append them to the table.
# usage: draw.sh UNIT TEST_DIR COUNT FILE...
# Half of COUNT (rounded up) is drawn from control lines, the rest from data lines.
set -eu
unit=$1
test=$2
count=$3
shift 3
root=$(cd "$(dirname "$0")/../.." && pwd)
table="$root/dv/mutants/mutants.tsv"
seed_file=$(mktemp)
trap 'rm -f "$seed_file"' EXIT
# fixed random source, so a draw can be repeated
yes "rdm-$unit" | head -c 65536 >"$seed_file"

ops=("==:!=" "!=:==" "&&:||" "||:&&" " + : - " " - : + " "1'b1:1'b0" "1'b0:1'b1" " < : <= " " > : >= " " & : | " " | : & " "~:" "!:" ">>>:>>" "[0]:[1]")
control_re='valid|state|count|cnt|_en\b|lock|ready|last|first|abort|drop|admit|if \(|case|full|empty|ptr|bank|slip|miss|clamp'

candidates=$(mktemp)
for f in "$@"; do
  # logic lines before the assertion section, no comments, no declarations
  awk -v file="$f" '
    /`ifndef SYNTHESIS/ { stop = 1 }
    stop { next }
    /^[ \t]*\/\// { next }
    /^[ \t]*(input|output|logic|localparam|parameter|typedef|import)/ { next }
    /^[ \t]*function/ { infunc = 1 }
    /endfunction/ { infunc = 0; next }
    infunc { next }
    /genvar|for \(|begin : g_|\$(error|fatal|warning|info|clog2)/ { next }
    # reset conditions are skipped: inverting a reset is caught by any test and says nothing of the testbench
    /rst_n/ { next }
    { print file "\t" NR "\t" $0 }
  ' "$root/$f"
done >"$candidates"

pick() {
  local want=$1 class=$2 filter=$3
  local n=0
  while IFS=$'\t' read -r file line text; do
    [ "$n" -ge "$want" ] && break
    if grep -q "$file	$line	" "$table" 2>/dev/null; then continue; fi
    # a row whose line has moved still holds its text
    trimmed=$(sed 's/^[[:space:]]*//; s/[[:space:]]*$//' <<<"$text")
    if awk -F'\t' -v f="$file" -v t="$trimmed" '$3 == f && $7 == t { found = 1 } END { exit !found }' "$table" 2>/dev/null; then
      continue
    fi
    for op in "${ops[@]}"; do
      old=${op%%:*}
      new=${op#*:}
      if [[ "$text" == *"$old"* ]]; then
        id=$(($(grep '^M' "$table" | cut -f1 | tr -d M | sed 's/^0*//' | sort -n | tail -n 1) + 1))
        mutated=${trimmed/"$old"/"$new"}
        label="$(sed 's/^ *//; s/ *$//' <<<"$old") -> $(sed 's/^ *//; s/ *$//' <<<"$new")"
        [ -n "$new" ] || label="$(sed 's/^ *//; s/ *$//' <<<"$old") -> (removed)"
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$unit" "$file" "$line" "$class" "$label" "$trimmed" "$mutated" "$test" >>"$table"
        n=$((n + 1))
        break
      fi
    done
  done < <(grep -P "$filter" "$candidates" | shuf --random-source="$seed_file")
}

[ -f "$table" ] || printf '# Deliberate test bugs. Each row is a one-line fault applied to a copy of the RTL by run.sh, never to the product.\nid\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\truns\n' >"$table"
ctrl=$(((count + 1) / 2))
pick "$ctrl" control "\t[0-9]+\t.*($control_re)"
pick "$((count - ctrl))" data "^(?!.*($control_re))"
rm -f "$candidates"
