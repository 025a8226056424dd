#!/usr/bin/env bash
# Draws mutant lines once and appends them to dv/mutants/mutants.tsv. The rows are deliberate test bugs:
# each is applied to a copy of the design by run.py, never to rtl/.
# usage: dv/mutants/draw.sh UNIT_GLOB COUNT SEED   (half of COUNT from control lines, half from data lines)
set -euo pipefail
cd "$(dirname "$0")/../.."
unit_glob=$1
count=$2
seed=$3
table=dv/mutants/mutants.tsv

# operators in fixed order; the first that applies to a drawn line is used
operators=(
  '==@!='
  '!=@=='
  '&&@||'
  '||@&&'
  "1'b1@1'b0"
  "1'b0@1'b1"
  ' + 1@ - 1'
  ' - 1@ + 1'
  ' < @ <= '
  ' >= @ > '
  '!@'
  '~@'
)

# candidate lines: assignments and conditions inside module bodies, not declarations, asserts or comments
candidates() {
  for file in rtl/${unit_glob}.sv; do
    awk -v f="$file" '
      /^`ifndef SYNTHESIS/ { skip = 1 } /^`endif/ { skip = 0; next }
      skip { next }
      /^[[:space:]]*\/\// { next }
      /(assign|<=|=|if \(|\?)/ && /(==|!=|&&|\|\||1.b[01]| \+ 1| - 1| <= | < | >= |!|~)/ &&
        !/^[[:space:]]*(input|output|logic|localparam|parameter|typedef|module|import)/ {
        print f ":" NR
      }' "$file"
  done
}

control_re='if \(|valid|ready|pop|push|grant|state|_en\b|full|empty|head|tail|credit|stall'
pick() {
  local class=$1 n=$2
  candidates | while IFS=: read -r file line; do
    text=$(sed -n "${line}p" "$file")
    if [[ "$text" =~ $control_re ]]; then kind=control; else kind=data; fi
    [ "$kind" = "$class" ] && echo "$file:$line"
  done | shuf -n "$n" --random-source=<(yes "$seed")
}

[ -f "$table" ] || printf 'id\tfile\tline\tclass\told\tnew\ttest\n' > "$table"
next=$(($(wc -l < "$table")))
half=$((count / 2))
for class in control data; do
  n=$half
  [ "$class" = data ] && n=$((count - half))
  pick "$class" "$n" | while IFS=: read -r file line; do
    text=$(sed -n "${line}p" "$file")
    for op in "${operators[@]}"; do
      from=${op%%@*}
      to=${op#*@}
      if [[ "$text" == *"$from"* ]]; then
        new=${text/"$from"/"$to"}
        old_trim=$(echo "$text" | sed 's/^[[:space:]]*//')
        new_trim=$(echo "$new" | sed 's/^[[:space:]]*//')
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" "$class" "$old_trim" "$new_trim" "-" >> "$table"
        next=$((next + 1))
        break
      fi
    done
  done
  next=$(($(wc -l < "$table")))
done
