#!/usr/bin/env bash
# Mutant line lookup

set -euo pipefail

if (($# != 4)); then
  echo "usage: $0 TABLE ID FILE LINE" >&2
  exit 2
fi
table=$1
id=$2
file=$3
line=$4

old=$(awk -F'\t' -v id="$id" '$1 == id { print $6; exit }' "$table")
# Compare lines with their spacing squeezed, because reformatting only realigns
trim() { sed 's/^[[:space:]]*//; s/[[:space:]]*$//; s/[[:space:]]\+/ /g'; }

# Follow the line from the commit that drew the row through the later edits
base=""
if git rev-parse --is-inside-work-tree >/dev/null 2>&1; then
  base=$(git log --format=%H -S"$id"$'\t' -- "$table" 2>/dev/null | tail -1)
fi
target=$line
if [[ -n $base ]]; then
  target=$(git diff -U0 "$base" -- "$file" | awk -v line="$line" '
    /^@@/ {
      split($2, old, ","); split($3, new, ",")
      start = -old[1]; count = (2 in old) ? old[2] : 1
      added = (2 in new) ? new[2] : 1
      if (count == 0) {
        if (start < line) shift += added
      } else if (line >= start && line < start + count) {
        gone = 1
      } else if (line >= start + count) {
        shift += added - count
      }
    }
    END { print gone ? 0 : line + shift }
  ')
fi

# Accept the line only if it still holds the old text
old=$(trim <<<"$old")
if ((target > 0)) && [[ $(sed -n "${target}p" "$file" | trim) == "$old" ]]; then
  echo "$target"
  exit 0
fi

# Else take the one line that now holds the text
mapfile -t matches < <(awk -v old="$old" '{ t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t); gsub(/[ \t]+/, " ", t) } t == old { print NR }' "$file")
if ((${#matches[@]} == 1)); then
  echo "${matches[0]}"
  exit 0
fi
exit 1
