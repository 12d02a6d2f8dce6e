#!/usr/bin/env bash
# Moves each mutant row whose line moved to the one line that now holds its text
set -euo pipefail

table=${1:-dv/mutants/table.tsv}
[ -f "$table" ] || { echo "no $table" >&2; exit 1; }
moved=$(mktemp)
trap 'rm -f "$moved"' EXIT

# A row follows its text only when the text occurs exactly once in its file,
# because a guess between two equal lines would change the fault
awk -F'\t' -v OFS='\t' '
  function trim(text) { sub(/^[[:space:]]+/, "", text); sub(/[[:space:]]+$/, "", text); return text }
  $1 ~ /^#/ || $1 == "id" || NF != 8 { print; next }
  {
    file = $2
    if (!(file in size)) {
      size[file] = 0
      while ((getline text < file) > 0) { lines[file, ++size[file]] = trim(text) }
      close(file)
    }
    if (lines[file, $3] == $5) { print; next }
    found = 0
    where = ""
    for (i = 1; i <= size[file]; i++) {
      if (lines[file, i] == $5) { found++; line = i; where = where " " i }
    }
    if (found == 1) { print $1 ": line " $3 " moved to " line > "/dev/stderr"; $3 = line }
    else if (found == 0) { print $1 ": line gone from " file > "/dev/stderr" }
    else { print $1 ": text found on lines" where ", left at " $3 > "/dev/stderr" }
    print
  }' "$table" > "$moved"
cat "$moved" > "$table"
