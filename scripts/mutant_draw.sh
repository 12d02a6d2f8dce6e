#!/usr/bin/env bash
# Draws mutant lines of rtl/uvl_UNIT.sv, or of an RTL file given by its path,
# and appends them to the mutant table
set -euo pipefail

usage="usage: [MUTANT_LINES=FIRST-LAST] mutant_draw.sh UNIT|FILE COUNT [TEST]"
unit=${1:?$usage}
count=${2:?$usage}
if [[ $unit == */* ]]; then
  file=$unit
  unit=$(basename "$file" .sv)
  unit=${unit#uvl_}
else
  file=rtl/uvl_${unit}.sv
fi
test=${3:-unit/$unit}
[[ $test == */* ]] || test=unit/$test
table=dv/mutants/table.tsv
operators=dv/mutants/operators.txt
[ -f "$file" ] || { echo "no $file" >&2; exit 1; }

if [ ! -f "$table" ]; then
  printf '# Deliberate test bugs. Each row is one fault applied to a copy of rtl/.\n' > "$table"
  printf 'id\tfile\tline\toperator\told\tnew\ttest\tstatus\n' >> "$table"
fi

# Seeded byte stream, so the same table gives the same draw
seeded() {
  openssl enc -aes-256-ctr -pass pass:"uvl-mutants-$unit-$(wc -l < "$table")" -nosalt \
    < /dev/zero 2> /dev/null
}

# MUTANT_LINES limits the draw to the lines of a change, for example 515-560
lines=${MUTANT_LINES:-1-999999}
first=${lines%-*}
last=${lines#*-}

# Candidates as "class line operator", skipping comments, declarations,
# resets and lines already in the table
candidates=$(awk -F'\t' -v file="$file" -v first="$first" -v last="$last" '
  function words(text, word,   count, rest) {
    count = 0; rest = " " text " "
    while (match(rest, "[^A-Za-z0-9_$]" word "[^A-Za-z0-9_$]")) {
      count++; rest = substr(rest, RSTART + RLENGTH - 1)
    }
    return count
  }
  FILENAME == ARGV[1] { if ($1 !~ /^#/) { old[$1] = $2 }; next }
  FILENAME == ARGV[2] { if ($2 == file) { taken[$3] = 1 }; next }
  {
    text = $0
    sub(/\/\/.*/, "", text)
    if (text ~ /always_(ff|comb)/) { depth = 0; inside = 1 }
    class = inside ? "control" : "data"
    if (inside) {
      depth += words(text, "begin") - words(text, "end")
      if (depth <= 0 && text ~ /(end|;)[[:space:]]*$/) { inside = 0 }
    }
    if (FNR in taken || FNR < first || FNR > last || text ~ /rst_n/ ||
        text ~ /^[[:space:]]*(localparam|parameter|input|output|logic|typedef|import)[^A-Za-z0-9_]/) { next }
    for (name in old) {
      if (name == "swap_ternary") { if (text ~ /[?][^:]*:/) print class, FNR, name }
      else if (index(text, old[name]) > 0) print class, FNR, name
    }
  }' "$operators" "$table" "$file" | sort -k2,2n -k3,3)

# One operator per line, half the lines from control logic where there are enough
drawn=$(shuf --random-source=<(seeded) <<< "$candidates" | awk -v count="$count" '
  NF == 3 && !seen[$2]++ { pool[$1, ++size[$1]] = $0 }
  END {
    control = int((count + 1) / 2)
    if (control > size["control"]) control = size["control"]
    data = count - control
    if (data > size["data"]) data = size["data"]
    control = count - data
    if (control > size["control"]) control = size["control"]
    for (i = 1; i <= control; i++) print pool["control", i]
    for (i = 1; i <= data; i++) print pool["data", i]
  }')
echo "drew $(grep -c . <<< "$drawn" || true) of $count lines, $(grep -c '^control' <<< "$drawn" || true) in control logic"

# Append rows
next_id=$(awk -F'\t' -v unit="$unit" '$1 ~ "^" unit "-" { n = substr($1, length(unit) + 2) + 0; if (n > max) max = n } END { print max + 1 }' "$table")
while read -r _ line operator; do
  [ -n "$line" ] || continue
  old_line=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//; s/[[:space:]]*$//')
  if [ "$operator" = swap_ternary ]; then
    new_line=$(sed -E 's/\?[[:space:]]*([^:]+[^:[:space:]])[[:space:]]*:[[:space:]]*([^;]+[^;[:space:]])/? \2 : \1/' <<< "$old_line")
  else
    IFS=$'\t' read -r old new < <(awk -F'\t' -v op="$operator" '$1 == op { print $2 "\t" $3 }' "$operators")
    new_line=$(awk -v o="$old" -v n="$new" '{ i = index($0, o); print substr($0, 1, i - 1) n substr($0, i + length(o)) }' <<< "$old_line")
  fi
  printf '%s-%02d\t%s\t%s\t%s\t%s\t%s\t%s\tactive\n' "$unit" "$next_id" "$file" "$line" \
    "$operator" "$old_line" "$new_line" "$test" >> "$table"
  next_id=$((next_id + 1))
done <<< "$drawn"
