#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw mutant lines and faults into the mutant table
# ============================================================================
# Usage: draw.sh SEED COUNT TEST FILE...
# Appends COUNT rows for the given RTL files, half of them on control lines.
# Rows already in the table are kept; later draws only add rows.
set -euo pipefail
seed=$1
count=$2
test=$3
shift 3
table=dv/mutants/mutants.tsv
if [ ! -f "$table" ]; then
  echo "# Deliberate test bugs, applied one at a time to a copy of the RTL by run.sh" >"$table"
  printf 'id\tfile\tline\told\tnew\ttest\n' >>"$table"
fi

# Fault operators, tried in this order on each drawn line
ops=('==@!=' '!=@==' '&&@||' '||@&&' '>=@>' ' > @ >= ' ' < @ <= '
  "1'b1@1'b0" "1'b0@1'b1" '+ 1@- 1' '- 1@+ 1' ' & @ | ' ' | @ & ' ' ^ @ | ' '!@')

# Candidate lines: code only, no declarations, ports or comments
candidates() {
  grep -Hn -E "==|!=|&&|\|\||>=| > | < |1'b[01]|\+ 1|- 1| & | \| | \^ |!" "$@" |
    grep -v -E ':[0-9]+:\s*(//|input|output|wire|reg|localparam|parameter|`|module|\.)' |
    grep -v -E '<= *\{|integer'
}
control='if \(|case|state|valid|ready|accept|hold|_ok|grant|busy|done'
control_lines() { candidates "$@" | grep -E "$control" || true; }
data_lines() { candidates "$@" | grep -v -E "$control" || true; }

# A unit with too few control lines takes the rest from its data lines
rand_src() { yes "$1"; }
half=$((count / 2))
available=$(control_lines "$@" | wc -l)
[ "$half" -gt "$available" ] && half=$available
{
  control_lines "$@" | shuf -n "$half" --random-source=<(rand_src "$seed")
  data_lines "$@" | shuf -n $((count - half)) --random-source=<(rand_src "$seed")
} | while IFS= read -r hit; do
  file=${hit%%:*}
  rest=${hit#*:}
  line=${rest%%:*}
  text=${rest#*:}
  for op in "${ops[@]}"; do
    from=${op%%@*}
    to=${op#*@}
    if [[ "$text" == *"$from"* ]]; then
      new=${text/"$from"/"$to"}
      [ "$new" = "$text" ] && continue
      # Rows that left the table keep their ids, so number past the highest
      last=$(awk -F'\t' '/^M[0-9]+\t/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
      next=$((last + 1))
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\n' "$next" "$file" "$line" \
        "$(echo "$text" | sed 's/^ *//')" "$(echo "$new" | sed 's/^ *//')" "$test" >>"$table"
      break
    fi
  done
done
