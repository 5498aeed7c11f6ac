#!/usr/bin/env bash
# draws one-line faults for a unit and appends them to the mutant table; rows are never redrawn
# usage: dv/mutants/draw.sh UNIT COUNT TEST [FILE ...]   (default files: rtl/UNIT.v and rtl/UNIT_*.v)
set -eu
cd "$(dirname "$0")/../.."

unit=$1
count=$2
test=$3
shift 3
files=("$@")
if [ ${#files[@]} -eq 0 ]; then
  files=(rtl/${unit}.v)
  for file in rtl/${unit}_*.v; do [ -f "$file" ] && files+=("$file"); done
fi
table=dv/mutants/mutants.tsv
control='valid|ready|state|count|cnt|ptr|credit|gnt|grant|req|flush|trap|head|tail|full|empty|busy|pend|done|sel|en_|_en|ack|room|live|idle|age|err'

# operators in a fixed order: the first one that occurs on the drawn line is applied once
old_ops=('==' '!=' '&&' '||' '>=' ' < ' ' + ' ' - ' "1'b1" "1'b0" ' & ' ' | ' ' ^ ' '~')
new_ops=('!=' '==' '||' '&&' '>' ' >= ' ' - ' ' + ' "1'b0" "1'b1" ' | ' ' & ' ' & ' '')

grep -q "^# id" "$table" 2> /dev/null || printf '# id\tunit\tfile\tline\told\tnew\ttest\n' > "$table"
# a later draw for the same unit only adds rows, on lines not drawn before
drawn_before=$(grep -c -P "^[0-9]+\t$unit\t" "$table" || true)
taken=$(grep -P "^[0-9]+\t$unit\t" "$table" | cut -f3,4 | tr '\t' ':' || true)

candidates() {
  local class=$1
  for file in "${files[@]}"; do
    awk -v f="$file" '
      /^\s*(\/\/|`|module|endmodule|input|output|parameter|localparam|wire|reg|integer|genvar)/ { next }
      /(==|!=|&&|\|\||>=| < | \+ | - |1'"'"'b[01]| & | \| | \^ |~)/ { print f ":" NR }
    ' "$file"
  done | while IFS=: read -r file line; do
    echo "$taken" | grep -q -x "$file:$line" && continue
    text=$(sed -n "${line}p" "$file")
    if [[ "$class" == control ]] && echo "$text" | grep -qiE "$control"; then echo "$file:$line"; fi
    if [[ "$class" == data ]] && ! echo "$text" | grep -qiE "$control"; then echo "$file:$line"; fi
  done
}

next_id=$(( $(cut -f1 "$table" | grep -E '^[0-9]+$' | sort -n | tail -n 1) + 1 ))
half=$(( (count + 1) / 2 ))
drawn=$(candidates control | shuf -n "$half" --random-source=<(yes "$next_id-$unit-control") || true)
short=$(( count - $(echo -n "$drawn" | grep -c . || true) ))
{
  [ -n "$drawn" ] && echo "$drawn"
  candidates data | shuf -n "$short" --random-source=<(yes "$next_id-$unit-data")
} | while IFS=: read -r file line; do
  text=$(sed -n "${line}p" "$file" | sed -E 's/^\s+//')
  for k in "${!old_ops[@]}"; do
    old=${old_ops[$k]}
    new=${new_ops[$k]}
    if [[ "$text" == *"$old"* ]]; then
      mutated=${text/"$old"/"$new"}
      printf '%d\t%s\t%s\t%d\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$text" "$mutated" "$test" >> "$table"
      next_id=$((next_id + 1))
      break
    fi
  done
done
