#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw mutant lines and faults into the mutant table
# ============================================================================
# Usage: draw.sh SEED COUNT TEST FILE...
#        draw.sh SEED each FILE:TEST...
# The first form appends COUNT rows for the given RTL files, half of them on
# control lines. The second appends one row per file, each with its own
# test; the half of the files with the largest share of control lines give
# control lines, the others data lines.
# Rows already in the table are kept; later draws only add rows.
set -euo pipefail
seed=$1
count=$2
shift 2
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
rand_src() { yes "$1"; }

# One row per drawn line, with the first operator that fits
add_rows() {
  local test=$1 hit file rest line text op from to new last
  while IFS= read -r hit; do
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
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\n' "$((last + 1))" "$file" "$line" \
          "$(echo "$text" | sed 's/^ *//')" "$(echo "$new" | sed 's/^ *//')" "$test" >>"$table"
        break
      fi
    done
  done
}

# One row per file
if [ "$count" = each ]; then
  control_files=$(for pair in "$@"; do
    echo "$(control_lines "${pair%%:*}" | wc -l) $(candidates "${pair%%:*}" | wc -l) $pair"
  done | awk '$2 > 0 { print $1 / $2, $3 }' | sort -s -k1,1gr | head -n $(($# / 2)) | cut -d' ' -f2)
  for pair in "$@"; do
    file=${pair%%:*}
    kinds=(data_lines control_lines)
    grep -qxF "$pair" <<<"$control_files" && kinds=(control_lines data_lines)
    # A file without lines of its kind takes the other kind
    hits=$(${kinds[0]} "$file")
    [ -n "$hits" ] || hits=$(${kinds[1]} "$file")
    [ -n "$hits" ] || { echo "draw.sh: no candidate line in $file" >&2; exit 1; }
    shuf -n 1 --random-source=<(rand_src "$seed:$file") <<<"$hits" | add_rows "${pair#*:}"
  done
  exit 0
fi

# A unit with too few control lines takes the rest from its data lines
test=$1
shift
half=$((count / 2))
available=$(control_lines "$@" | wc -l)
[ "$half" -gt "$available" ] && half=$available
{
  control_lines "$@" | shuf -n "$half" --random-source=<(rand_src "$seed")
  data_lines "$@" | shuf -n $((count - half)) --random-source=<(rand_src "$seed")
} | add_rows "$test"
