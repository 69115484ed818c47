#!/bin/bash
# draws the lines of the deliberate test bugs once; later draws only append rows
# usage: draw.sh COUNT SEED [UNIT...] >> mutants/table.tsv
set -eu
count="$1"
seed="$2"
shift 2
units="$*"
[ -n "$units" ] || units=$(awk '{print $1}' mutants/tests.map)
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# logic lines of the units, no declarations, checkers or models
for unit in $units; do
  f="rtl/$unit.sv"
  grep -n -v -E '^\s*(//|$|logic|input|output|localparam|parameter|typedef|import|module|endmodule|end|begin|function|endfunction|`)' "$f" \
    | sed "s|^|$f:|" || true
done > "$work/lines"

: > "$work/control"
: > "$work/data"
while IFS= read -r row; do
  text="${row#*:*:}"
  ops=$(mutants/mutate.py candidates "$text")
  [ -n "$ops" ] || continue
  if echo "$text" | grep -q -E '\b(if|else|case|state|valid|ready|done|busy|pending|start|taken|enable|count)\b'; then
    echo "$row" >> "$work/control"
  else
    echo "$row" >> "$work/data"
  fi
done < "$work/lines"

half=$((count / 2))
{
  shuf -n "$half" --random-source=<(yes "$seed") "$work/control"
  shuf -n "$((count - half))" --random-source=<(yes "$seed") "$work/data"
} > "$work/drawn"

# ids go on from the highest in the table, since rows whose lines are gone leave gaps
n=$(tail -n +2 mutants/table.tsv 2>/dev/null | cut -f1 | sort -n | tail -1)
n=${n:-0}
while IFS= read -r row; do
  file="${row%%:*}"
  rest="${row#*:}"
  line="${rest%%:*}"
  text="${rest#*:}"
  read -r -a ops <<< "$(mutants/mutate.py candidates "$text")"
  n=$((n + 1))
  op="${ops[$((n % ${#ops[@]}))]}"
  unit=$(basename "$file" .sv)
  test=$(awk -v u="$unit" '$1 == u {print $2}' mutants/tests.map)
  old=$(echo "$text" | sed 's/^\s*//')
  new=$(python3 -c 'import sys; sys.path.insert(0, "mutants"); import mutate; print(mutate.apply(sys.argv[1], sys.argv[2]).strip())' "$text" "$op")
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$n" "$file" "$line" "$op" "$old" "$new" "$test"
done < "$work/drawn"
