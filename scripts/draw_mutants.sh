#!/usr/bin/env bash
# =============================================================================
# draw_mutants.sh : draw one-line RTL faults and append them to the table
# =============================================================================
# Usage: draw_mutants.sh SEED COUNT KIND TEST FILE...
# Lines are drawn with shuf from the given files, the seed being a readable
# name. The first operator of the fixed list that applies to a line gives its
# fault. Rows are appended to dv/mutants/mutants.tsv and never rewritten.
set -euo pipefail
seed=$1
count=$2
kind=$3
test=$4
shift 4
table=dv/mutants/mutants.tsv

# Fixed operator list: old text@new text
operators=(
  '==@!='
  '!=@=='
  '&&@||'
  '||@&&'
  '>=@>'
  "1'b1@1'b0"
  "1'b0@1'b1"
  ' + 1@ - 1'
  ' - 1@ + 1'
  ' + @ - '
  ' & @ | '
  ' | @ & '
)

if [ ! -f "$table" ]; then
  printf '# Deliberate test bugs (mutants), applied only to copies by scripts/run_mutants.sh\n' > "$table"
  printf 'id\tfile\tline\told\tnew\tkind\ttest\tnote\n' >> "$table"
fi
# Numbering continues after the highest id in the table, or from
# MUTANT_FIRST_ID when that is higher, so that no removed id is given again
last=$(grep -v '^#' "$table" | tail -n +2 | cut -f1 | tr -d 'M' | sort -n | tail -n 1)
next=$((10#${last:-0} + 1))
[ "$next" -gt "${MUTANT_FIRST_ID:-0}" ] || next=$MUTANT_FIRST_ID

candidates=$(for f in "$@"; do
  grep -n '' "$f" | grep -v '^[0-9]*:\s*//' | grep -v 'assert\|\$display\|\$error\|localparam\|parameter\|import\|typedef' \
    | sed "s|^|$f:|"
done | shuf --random-source=<(yes "$seed"))

constant_assignment="<= *1'b[01];"
drawn=0
while IFS= read -r entry && [ "$drawn" -lt "$count" ]; do
  file=${entry%%:*}
  rest=${entry#*:}
  line=${rest%%:*}
  text=${rest#*:}
  for op in "${operators[@]}"; do
    old=${op%%@*}
    new=${op#*@}
    # Constant reset and default assignments give mostly equivalent faults
    if [[ "$old" == "1'b"* ]] && [[ "$text" =~ $constant_assignment ]]; then
      continue
    fi
    if [[ "$text" == *"$old"* ]]; then
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$next" "$file" "$line" "$old" "$new" "$kind" "$test" \
        >> "$table"
      next=$((next + 1))
      drawn=$((drawn + 1))
      break
    fi
  done
done <<< "$candidates"
echo "drew $drawn rows into $table"
