#!/usr/bin/env bash
# Mutant draw

set -euo pipefail

if (($# < 2 || $# > 3)) || [[ ! $1 =~ ^[0-9]+$ || ! $2 =~ ^[1-9][0-9]*$ || ! ${3:-control} =~ ^(control|other)$ ]]; then
  echo "usage: $0 SEED COUNT [control|other]" >&2
  exit 2
fi
seed=$1
count=$2
only_class=${3:-}

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
cd "$root"
table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
# Draw from the units named in MUTANT_UNITS, else from every unit
read -ra units <<<"${MUTANT_UNITS:-order bufmgr sched pacer regs wheel shaper}"
operators=(invert_condition swap_equality and_to_or off_by_one swap_less stuck_at drop_term swap_plus_minus drop_negation)

# Give shuf a repeatable stream for each draw
random_stream() {
  openssl enc -aes-256-ctr -pass "pass:stm-mutants-$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null
}

# List candidate lines as unit, file, line, class and text
list_lines() {
  local unit file
  for unit in "${units[@]}"; do
    for file in rtl/"$unit"/*.sv; do
      [[ -f $file ]] || continue
      # shellcheck disable=SC2053
      [[ -z ${MUTANT_FILES:-} || $file == $MUTANT_FILES ]] || continue
      awk -v unit="$unit" -v file="$file" '
        {
          text = $0
          sub(/\/\/.*/, "", text)
          gsub(/^[ \t]+|[ \t]+$/, "", text)
        }
        text == "" { next }
        /always_(ff|comb)/ { in_always = 1; depth = 0 }
        {
          words = " " text " "
          gsub(/[^A-Za-z0-9_]+/, " ", words)
          opens = gsub(/ begin /, " begin ", words)
          closes = gsub(/ end /, " end ", words)
          class = in_always ? "control" : "other"
          if (in_always) {
            depth += opens - closes
            if (depth <= 0 && (closes > 0 || text ~ /;$/) && text !~ /always_/) in_always = 0
          }
        }
        # Skip assertions, which may run over several lines
        in_assert { if (text ~ /;$/) in_assert = 0; next }
        text ~ /assert|property|cover|\|->|\|=>/ { if (text !~ /;$/) in_assert = 1; next }
        class == "other" && text !~ / = / && text ~ /^(logic|bit|int|integer|wire|reg|genvar|[A-Za-z0-9_]+_t)([^A-Za-z0-9_]|$)/ { next }
        text ~ /^if \(!?i_rst_n\)/ { next }
        text ~ /^(module|import|parameter|localparam|typedef|function|endfunction|input|output|end|begin|else|default)([^A-Za-z0-9_]|$)/ { next }
        text ~ /^[a-z_0-9]+ *:$/ { next }
        class == "control" && text !~ /(<=|[^=!<>]=[^=])|^if \(|^case/ { next }
        { printf "%s\t%s\t%d\t%s\t%s\n", unit, file, NR, class, text }
      ' "$file"
    done
  done
}

# Print the operators that change a line
operators_for() {
  local text=$1 operator
  for operator in "${operators[@]}"; do
    [[ -n $(mutate "$operator" "$text") ]] && echo "$operator"
  done
  return 0
}

# Patterns of the operators
condition_pattern='^(.*)(if \()(.*)(\) begin|\))$'
number_pattern="^(.*[^A-Za-z0-9_'[])([0-9]+)([^0-9A-Za-z_'].*)\$"
less_pattern='^(.*[^<]) < (.*)$'
less_equal_pattern='^(.*(if|[?]|&&|[|][|]|[(]).*) <= (.*)$'
greater_pattern='^(.*) > (.*)$'
greater_equal_pattern='^(.*) >= (.*)$'
assign_pattern='^([A-Za-z_][]A-Za-z0-9_.[:+ -]* (<=|=) )(.+);$'
term_pattern="^(.*[^ +]) [+] [A-Za-z0-9_'.]+([(][^()]*[)]|\\[[^]]*\\])?(.*)\$"
negation_pattern='^(.*[^!=])!([A-Za-z_(].*)$'

# Apply one operator to a line, printing nothing if it does not apply
mutate() {
  local operator=$1 text=$2 new=$2
  case $operator in
    invert_condition)
      [[ $text =~ $condition_pattern ]] &&
        new="${BASH_REMATCH[1]}${BASH_REMATCH[2]}!(${BASH_REMATCH[3]})${BASH_REMATCH[4]}"
      ;;
    swap_equality)
      if [[ $text == *" == "* ]]; then
        new=${text/ == / != }
      elif [[ $text == *" != "* ]]; then
        new=${text/ != / == }
      fi
      ;;
    and_to_or)
      if [[ $text == *" && "* ]]; then
        new=${text/ && / || }
      elif [[ $text == *" & "* ]]; then
        new=${text/ & / | }
      fi
      ;;
    off_by_one)
      [[ $text =~ $number_pattern ]] &&
        new="${BASH_REMATCH[1]}$((10#${BASH_REMATCH[2]} + 1))${BASH_REMATCH[3]}"
      ;;
    swap_less)
      if [[ $text =~ $less_pattern ]]; then
        new="${BASH_REMATCH[1]} <= ${BASH_REMATCH[2]}"
      elif [[ $text =~ $less_equal_pattern ]]; then
        new="${BASH_REMATCH[1]} < ${BASH_REMATCH[3]}"
      elif [[ $text =~ $greater_pattern ]]; then
        new="${BASH_REMATCH[1]} >= ${BASH_REMATCH[2]}"
      elif [[ $text =~ $greater_equal_pattern ]]; then
        new="${BASH_REMATCH[1]} > ${BASH_REMATCH[2]}"
      fi
      ;;
    stuck_at)
      # Take the stuck value from the line length so that a draw repeats
      if [[ $text =~ $assign_pattern && ${BASH_REMATCH[3]} != "'0" && ${BASH_REMATCH[3]} != "'1" ]]; then
        new="${BASH_REMATCH[1]}'$((${#text} % 2));"
      fi
      ;;
    drop_term)
      [[ $text =~ $term_pattern ]] &&
        new="${BASH_REMATCH[1]}${BASH_REMATCH[3]}"
      ;;
    swap_plus_minus)
      if [[ $text == *" + "* ]]; then
        new=${text/ + / - }
      elif [[ $text == *" - "* && $text != *"-1:"* ]]; then
        new=${text/ - / + }
      fi
      ;;
    drop_negation)
      [[ $text =~ $negation_pattern ]] &&
        new="${BASH_REMATCH[1]}${BASH_REMATCH[2]}"
      ;;
  esac
  [[ $new != "$text" ]] && echo "$new"
  return 0
}

# Start the table, or continue its numbering
if [[ ! -f $table ]]; then
  printf 'id\tunit\tfile\tline\toperator\told\tnew\ttest\n' >"$table"
fi
last_id=$(awk -F'\t' 'NR > 1 { sub(/^M/, "", $1); if ($1 + 0 > max) max = $1 + 0 } END { print max + 0 }' "$table")

# Pick the unit's random test, else the first listed test of its own bench,
# else the top bench's random traffic
default_test() {
  local row
  row=$(awk -v bench="$1" '$1 == bench && $2 == "random" { print $1 ":" $2 ":" $3; exit }' dv/tests.list 2>/dev/null)
  [[ -z $row ]] && row=$(awk -v bench="$1" '$1 == bench { print $1 ":" $2 ":" $3; exit }' dv/tests.list 2>/dev/null)
  [[ -z $row ]] && row=$(awk '$1 == "top" && $2 == "random_mixed" { print $1 ":" $2 ":" $3; exit }' dv/tests.list 2>/dev/null)
  [[ -z $row ]] && row=$(awk '$1 == "top" { print $1 ":" $2 ":" $3; exit }' dv/tests.list 2>/dev/null)
  echo "${row:--}"
}

candidates=$(list_lines)
control_count=$((count / 2))
other_count=$((count - control_count))

# Draw one class only when a row of that class is replaced
if [[ $only_class == control ]]; then
  control_count=$count
  other_count=0
elif [[ $only_class == other ]]; then
  control_count=0
  other_count=$count
fi
echo "drawing $control_count control and $other_count other lines with seed $seed"

id=$last_id
drawn=0
for class in control other; do
  wanted=$control_count
  [[ $class == other ]] && wanted=$other_count
  taken=0
  while IFS=$'\t' read -r unit file line _ text; do
    ((taken < wanted)) || break
    # Skip lines already in the table
    if awk -F'\t' -v f="$file" -v l="$line" '$3 == f && $4 == l { found = 1 } END { exit !found }' "$table"; then
      continue
    fi
    mapfile -t usable < <(operators_for "$text")
    ((${#usable[@]} > 0)) || continue
    operator=$(printf '%s\n' "${usable[@]}" | shuf -n 1 --random-source=<(random_stream "$seed-$file-$line"))
    new=$(mutate "$operator" "$text")
    id=$((id + 1))
    taken=$((taken + 1))
    printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$operator" \
      "$text" "$new" "$(default_test "$unit")" >>"$table"
    echo "M$(printf '%03d' "$id") $file:$line $operator"
  done < <(grep -P "\t$class\t" <<<"$candidates" | shuf --random-source=<(random_stream "$seed-$class"))
  drawn=$((drawn + taken))
  ((taken == wanted)) || echo "only $taken $class lines could be drawn"
done
echo "$drawn rows added to $table"
