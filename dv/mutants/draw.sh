#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw mutant lines of one unit into the table
# =============================================================================
# Usage: draw.sh UNIT TEST COUNT SEED FILE...
# Half of the rows, rounded up, come from control lines, or all of them from
# the kind named in DRAW_KIND. Rows are appended to mutants.tsv and never
# rewritten.
set -euo pipefail
cd "$(dirname "$0")/../.."

unit=$1
test=$2
count=$3
seed=$4
shift 4
files=("$@")
table=dv/mutants/mutants.tsv

# Fixed operator list, tried in this order on each drawn line
old_text=('==' '!=' '<=' '>=' ' < ' ' > ' '&&' '||' "1'b1" "1'b0" ' + 1' ' - 1' '~' '!')
new_text=('!=' '==' '<' '>' ' <= ' ' >= ' '||' '&&' "1'b0" "1'b1" ' + 2' ' - 2' '' '')

control_words='(if \(|valid|ready|state|_en|grant|block|mode|busy|full|empty|legal|hit)'

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

# file:line:text of assignments and conditions, without comments and checks
candidates() {
  grep -nH -E '(<=|=|if \(|\? )' "${files[@]}" |
    grep -v -E '^[^:]+:[0-9]+:\s*(//|`|localparam|parameter|import|input|output|typedef|logic)' |
    grep -v -E 'assert|cover|\$(error|fatal|display)' || true
}

next_id=$(($(grep -o '^M[0-9]*' "$table" 2>/dev/null | tr -d M | sort -n | tail -1) + 1))

draw() {
  local kind=$1 want=$2 got=0 row file rest line text i lhs rhs
  while IFS= read -r row; do
    ((got < want)) || break
    file=${row%%:*}
    rest=${row#*:}
    line=${rest%%:*}
    text=${rest#*:}
    if [[ $kind == control ]]; then
      grep -q -E "$control_words" <<<"$text" || continue
    else
      grep -q -E "$control_words" <<<"$text" && continue
    fi
    awk -F'\t' -v f="$file" -v l="$line" '$4 == f && $5 == l { found = 1 } END { exit !found }' \
      "$table" 2>/dev/null && continue
    # Mutate only the right-hand side, so an assignment stays an assignment
    lhs=""
    rhs=$text
    if [[ $text =~ ^([^=\(]*[^=!\<\>\ ]\ *(\<=|=)\ ) ]]; then
      lhs=${BASH_REMATCH[1]}
      rhs=${text#"$lhs"}
    fi
    for i in "${!old_text[@]}"; do
      if [[ $rhs == *"${old_text[i]}"* ]]; then
        printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "M$next_id" "$unit" "$kind" "$file" "$line" \
          "$(sed 's/^[[:space:]]*//' <<<"$text")" \
          "$(sed 's/^[[:space:]]*//' <<<"$lhs${rhs/"${old_text[i]}"/"${new_text[i]}"}")" \
          "$test" >>"$table"
        next_id=$((next_id + 1))
        got=$((got + 1))
        break
      fi
    done
  done < <(candidates | shuf --random-source=<(random_source "$seed-$kind"))
}

case ${DRAW_KIND:-} in
  control | data) draw "$DRAW_KIND" "$count" ;;
  *)
    draw control $(((count + 1) / 2))
    draw data $((count / 2))
    ;;
esac
