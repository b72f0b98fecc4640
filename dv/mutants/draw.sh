#!/usr/bin/env bash
# Usage: dv/mutants/draw.sh UNIT COUNT SEED TEST [CONTROL]
#
# Draws COUNT lines of one unit's RTL with shuf and appends one mutant row per
# line to dv/mutants/mutants.tsv. CONTROL of them (COUNT/2 by default) are
# control lines. TEST is the make target that must catch them, or a list such
# as "sgn_cdc_fifo=test-cdc_fifo,*=test-top_gaps" that names the target per
# file (by module name, with * for the rest). A unit is drawn once, and lines
# that already have a row are never drawn again.
#
# Candidate lines exclude blank lines, comments, compiler directives,
# declarations, process headers and everything from the first assertion of a
# module to its end. A line is control when it holds a condition (if, case, ?,
# a comparison, &&, || or !) or assigns a signal whose name contains valid,
# ready, full, empty, state, busy, req, ack, pulse or en as a word part. Every
# other line is datapath.
set -euo pipefail

cd "$(dirname "$0")/../.."
TABLE=dv/mutants/mutants.tsv
OPERATORS=dv/mutants/operators.txt

if [ $# -lt 4 ] || [ $# -gt 5 ]; then
  sed -n '2,4s/^# \{0,1\}//p' "$0" >&2
  exit 2
fi
unit=$1
count=$2
seed=$3
test_target=$4
control=${5:-$((count / 2))}
[ "$control" -le "$count" ] || { echo "draw: CONTROL exceeds COUNT" >&2; exit 2; }

# UNIT FILES
shopt -s nullglob
codegen_files=(rtl/corr/sgn_code_gen.sv rtl/corr/sgn_corr_nco.sv rtl/corr/sgn_corr_prep.sv)
case "$unit" in
  sample) files=(rtl/fe/*.sv) ;;
  acquisition) files=(rtl/acq/*.sv) ;;
  codegen) files=("${codegen_files[@]}") ;;
  correlator)
    files=()
    for file in rtl/corr/*.sv; do
      [[ " ${codegen_files[*]} " == *" $file "* ]] || files+=("$file")
    done
    ;;
  tlp) files=(rtl/tlp/*.sv) ;;
  lock) files=(rtl/lock/*.sv) ;;
  host) files=(rtl/host/*.sv) ;;
  *) echo "draw: unknown unit $unit (sample, acquisition, codegen, correlator, tlp, lock, host)" >&2; exit 2 ;;
esac
[ ${#files[@]} -gt 0 ] || { echo "draw: unit $unit has no RTL files yet" >&2; exit 1; }
[ -f "$TABLE" ] || { echo "draw: $TABLE is missing" >&2; exit 1; }
# REPLACE=1 draws a row that replaces one which left the table (a mutant that
# did not build), so a unit keeps its share.
if [ "${REPLACE:-0}" != 1 ] && awk -F'\t' -v unit="$unit" '$2 == unit { found = 1 } END { exit !found }' "$TABLE"; then
  echo "draw: unit $unit already has rows in $TABLE" >&2
  exit 1
fi

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Seeded random bytes so that every shuf below is reproducible
random_source() {
  python3 -c 'import random, sys; random.seed(sys.argv[1]); sys.stdout.buffer.write(random.randbytes(1 << 20))' "$seed-$1"
}

# CANDIDATE LINES
# Output: file, line number, kind and the line without its indentation.
awk '
  FNR == 1 { in_assert = 0 }
  {
    text = $0
    sub(/^[ \t]+/, "", text)
    sub(/[ \t]+$/, "", text)
    code = text
    sub(/[ \t]*\/\/.*$/, "", code)
  }
  /^[ \t]*endmodule/ { in_assert = 0; next }
  in_assert { next }
  code ~ /(^|[^A-Za-z0-9_$])(assert|assume|cover|property|sequence)([^A-Za-z0-9_]|$)/ || text ~ /^\/\/ *ASSERTIONS/ {
    in_assert = 1
    next
  }
  code == "" || code ~ /^(\/\*|\*|`)/ { next }
  code ~ /^(logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|input|output|inout|parameter|localparam|typedef|struct|enum|import|export|module|package|endpackage|function|endfunction|task|endtask|generate|endgenerate|begin|end|else|endcase|default|always|always_ff|always_comb|always_latch|initial|final|for|while|return|timeunit|timeprecision)([^A-Za-z0-9_]|$)/ { next }
  code ~ /^[A-Za-z_][A-Za-z0-9_:]*_(t|e)[ \t]+[A-Za-z_]/ { next }
  code ~ /^[A-Z][A-Z0-9_]*[ \t]*(=|,|$)/ { next }
  code ~ /^[}).,;]/ { next }
  {
    kind = "datapath"
    if (code ~ /(^|[^A-Za-z0-9_])(if|case|casez|unique|priority)([^A-Za-z0-9_]|$)/ || code ~ /\?|==|!=|&&|\|\||!|>=|[ \t]<[ \t]|[ \t]>[ \t]/) kind = "control"
    target = code
    if (match(target, /^[A-Za-z_][A-Za-z0-9_.\[\]:]*[ \t]*(<=|=)/)) {
      target = substr(target, 1, RLENGTH)
      if (target ~ /(valid|ready|full|empty|state|busy|req|ack|pulse|_en|^en)/) kind = "control"
    }
    printf "%s\t%d\t%s\t%s\n", FILENAME, FNR, kind, text
  }
' "${files[@]}" > "$work/candidates"

# Skip lines that already have a row
awk -F'\t' 'NR == FNR { if ($1 ~ /^M[0-9]+$/) taken[$3 "\t" $4] = 1; next } !(($1 "\t" $2) in taken)' \
  "$TABLE" "$work/candidates" > "$work/fresh"

# APPLICABLE OPERATORS
: > "$work/applicable"
while IFS=$'\t' read -r name pattern replacement _; do
  case "$name" in '#'* | '') continue ;; esac
  cut -f4 "$work/fresh" | grep -nE -- "$pattern" | cut -d: -f1 \
    | sed "s/\$/\t$name/" >> "$work/applicable" || true
done < "$OPERATORS"
# A line that already assigns zero cannot be stuck at zero
cut -f4 "$work/fresh" | grep -nE -- "(<=|=)[[:space:]]*('0|'b0|[0-9]+'[bdh]0+|0)[[:space:]]*;" | cut -d: -f1 \
  | sed 's/$/\tstuck_zero/' > "$work/no_op" || true
grep -vxF -f "$work/no_op" "$work/applicable" > "$work/applicable.kept" || true
mv "$work/applicable.kept" "$work/applicable"
cut -f1 "$work/applicable" | sort -n -u > "$work/usable"
fallback=$(grep -v '^#' "$OPERATORS" | grep . | tail -n 1 | cut -f1)

pick() {  # pick KIND NUMBER
  awk -F'\t' -v kind="$1" 'NR == FNR { usable[$1] = 1; next } (FNR in usable) && $3 == kind { print FNR }' \
    "$work/usable" "$work/fresh" > "$work/pool.$1"
  local available
  available=$(wc -l < "$work/pool.$1")
  if [ "$available" -lt "$2" ]; then
    echo "draw: unit $unit has $available $1 lines with an operator, $2 needed" >&2
    exit 1
  fi
  [ "$2" -eq 0 ] || shuf -n "$2" --random-source=<(random_source "$1") "$work/pool.$1"
}
{
  pick control "$control"
  pick datapath $((count - control))
} > "$work/drawn"

# ROWS
next_id=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > top) top = n } END { print top + 1 }' "$TABLE")
while read -r index; do
  IFS=$'\t' read -r file line kind text < <(sed -n "${index}p" "$work/fresh")
  operator=$(awk -F'\t' -v index_="$index" -v fallback="$fallback" '
      $1 == index_ { choices[++n] = $2 }
      END { for (i = 1; i <= n; i++) if (choices[i] != fallback || n == 1) print choices[i] }
    ' "$work/applicable" | shuf -n 1 --random-source=<(random_source "$file:$line"))
  IFS=$'\t' read -r _ pattern replacement _ < <(awk -F'\t' -v name="$operator" '$1 == name' "$OPERATORS")
  new_text=$(printf '%s\n' "$text" | sed -E "s"$'\001'"$pattern"$'\001'"$replacement"$'\001')
  if [ "$(tr -d ' \t' <<< "$new_text")" = "$(tr -d ' \t' <<< "$text")" ]; then
    echo "draw: operator $operator left $file:$line unchanged" >&2
    exit 1
  fi
  target=$test_target
  if [[ "$test_target" == *=* ]]; then
    module=$(basename "$file" .sv)
    target=$(tr ',' '\n' <<< "$test_target" | awk -F= -v module="$module" \
      '$1 == module { print $2; found = 1; exit } $1 == "*" { fallback = $2 } END { if (!found) print fallback }')
    [ -n "$target" ] || { echo "draw: no test named for $file" >&2; exit 1; }
  fi
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$next_id" "$unit" "$file" "$line" "$text" "$new_text" \
    "$kind" "$target" "$operator" >> "$TABLE"
  echo "M$(printf %02d "$next_id") $file:$line ($kind, $operator)"
  next_id=$((next_id + 1))
done < "$work/drawn"
