#!/usr/bin/env bash
# Draw deliberate test bugs (mutants) into dv/mutants/mutants.tsv
#
# usage: draw.sh COUNT SEED [UNIT...]
# Lines are drawn with shuf across the RTL of the units in dv/mutants/units.tsv, or of the
# named units alone, half of them in control logic. Each line gets the first operator of
# the fixed list below that applies to it. Rows already in the table stay, and their lines
# are not drawn again; new draws only add rows. A new row's test column holds its unit's
# candidate pattern from units.tsv, and the row gives no verdict until that is replaced by
# the one test that kills it.
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:-30}
seed=${2:-2026}
shift $(($# < 2 ? $# : 2))
selected=" $* "
table=dv/mutants/mutants.tsv
units=dv/mutants/units.tsv

# Refuse a unit that the unit table does not name
for unit in "$@"; do
  awk -F'\t' -v u="$unit" '$1 == u { found = 1 } END { exit !found }' "$units" ||
    { echo "draw.sh: no unit '$unit' in $units" >&2; exit 1; }
done

# Fixed operator list: pattern@@replacement (sed -E syntax), applied once on the line
operators=(
  ' == @@ != '
  ' != @@ == '
  ' && @@ || '
  ' \|\| @@ \&\& '
  ' < @@ >= '
  ' >= @@ < '
  ' \+ @@ - '
  ' - @@ + '
  "1'b1@@1'b0"
  "1'b0@@1'b1"
  '\(!@@('
  ' & @@ | '
  ' \| @@ \& '
  '~@@'
)

# List candidate lines as file:line:class, skipping declarations, comments and checks
candidates() {
  local unit file
  while IFS=$'\t' read -r unit glob test enabled; do
    [[ "$unit" =~ ^# ]] && continue
    [ "$selected" = "  " ] || [[ "$selected" == *" $unit "* ]] || continue
    for file in $glob; do
      awk -v f="$file" -v u="$unit" '
        /`ifndef SYNTHESIS/ { sim = 1 }
        sim && /`endif/ { sim = 0; next }
        sim { next }
        /^[[:space:]]*\/\// { next }
        /^[[:space:]]*(`|import|localparam|parameter|typedef|input|output|logic|module|endmodule|end|begin|else|case|default|for|genvar)([^a-z_]|$)/ { next }
        /assert|cover|\$error|\$fatal|\$display|RBT_ASSERT|RBT_COVER|: gen_|if \(!rst|if \(!both|\|->|\|=>/ { next }
        !/( == | != | && | \|\| | < | >= | \+ | - |1.b[01]|\(!| & | \| |~)/ { next }
        { cls = ($0 ~ /(if \(|\?|valid|ready|push|pop|full|empty|state|_en|grant|req|last|first|start|stop|done|clear|flush)/) ? "control" : "data"
          print u "\t" f "\t" FNR "\t" cls }' "$file"
    done
  done <"$units" | drop_drawn
}

# Drop the lines that rows of the table already hold
drop_drawn() {
  if [ -f "$table" ]; then
    awk -F'\t' 'NR == FNR { if ($1 ~ /^M[0-9]/) drawn[$3 "\t" $4] = 1; next }
      !(($2 "\t" $3) in drawn)' "$table" -
  else
    cat
  fi
}

pick() {
  local class=$1 n=$2
  awk -F'\t' -v c="$class" '$4 == c' <<<"$pool" |
    shuf -n "$n" --random-source=<(yes "$seed-$class")
}

if [ ! -f "$table" ]; then
  printf '# Deliberate test bugs (mutants), drawn by dv/mutants/draw.sh %s %s. Each row is applied to a copy\n' "$count" "$seed" >"$table"
  printf '# of the tree by dv/mutants/run_mutants.sh and never to the product.\n' >>"$table"
  printf 'id\tunit\tfile\tline\tclass\told\tnew\ttest\n' >>"$table"
fi
next_id=$(($(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > m) m = n } END { print m + 0 }' "$table") + 1))

# List the candidates once, before the table grows
pool=$(candidates)

{
  pick control $((count / 2))
  pick data $((count - count / 2))
} | while IFS=$'\t' read -r unit file line class; do
  text=$(sed -n "${line}p" "$file")
  for op in "${operators[@]}"; do
    pattern=${op%@@*}
    replacement=${op#*@@}
    if grep -qE -- "$pattern" <<<"$text"; then
      new=$(sed -E "s/$pattern/$replacement/" <<<"$text")
      [ "$new" != "$text" ] || continue
      test=$(awk -F'\t' -v u="$unit" '$1 == u { print $3 }' "$units")
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$file" "$line" "$class" \
        "$(sed -E 's/^\s+//' <<<"$text")" "$(sed -E 's/^\s+//' <<<"$new")" "$test" >>"$table"
      next_id=$((next_id + 1))
      break
    fi
  done
done
echo "$(($(grep -vc '^#' "$table") - 1)) rows in $table"
