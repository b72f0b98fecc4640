#!/usr/bin/env bash
# Usage: dv/mutants/run.sh [ID ...]
#
# Runs every mutant of the units listed in dv/mutants/enabled.txt, or the
# given rows. Each mutant is applied to its own copy of rtl/ under
# build/mutants/ID, and the row's make target runs against that copy. A
# mutant is killed only when its test ran and reported a failure. A build
# error, a crash or a time-out is not a kill and fails the run, and so does
# a surviving mutant without a waiver.
set -euo pipefail

cd "$(dirname "$0")/../.."
root=$PWD
TABLE=dv/mutants/mutants.tsv
ENABLED=dv/mutants/enabled.txt
OUT=build/mutants
MUTANT_JOBS=${MUTANT_JOBS:-4}
MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-1200}
MAX_WAIVERS=2
# Failure reports that only a test that ran can print: a closing line with
# failures, or a run-time error or fatal of the simulator (time-stamped).
FAILURE='^[0-9]+ passed, [1-9][0-9]* failed|^\[[0-9]+\] %(Error|Fatal)'

rows() {
  awk -F'\t' '$1 ~ /^M[0-9]+$/' "$TABLE"
}

# ONE MUTANT
# Writes build/mutants/ID/result as "ID<tab>result<tab>detail".
run_one() {
  local id=$1 unit file line old new kind test_target rest
  IFS=$'\t' read -r _ unit file line old new kind test_target rest < <(rows | awk -F'\t' -v id="$id" '$1 == id')
  local dir=$OUT/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  local result="$dir/result"

  # Shadow tree: a private rtl/ and links to everything else
  cp -r rtl "$dir/rtl"
  for entry in * .ci; do
    case "$entry" in rtl | build) continue ;; esac
    [ -e "$entry" ] && ln -s "$root/$entry" "$dir/$entry"
  done

  local target=$dir/$file
  if [ ! -f "$target" ]; then
    printf '%s\tline gone\t%s is missing\n' "$id" "$file" > "$result"
    return
  fi
  local actual
  actual=$(sed -n "${line}p" "$target" | sed -E 's/^[[:space:]]+//; s/[[:space:]]+$//')
  if [ "$actual" != "$old" ]; then
    # The line may have moved; accept a single exact match elsewhere
    local matches
    matches=$(OLD_LINE="$old" awk '
      { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
      text == ENVIRON["OLD_LINE"] { print FNR }
    ' "$target")
    if [ "$(printf '%s\n' "$matches" | grep -c .)" -ne 1 ]; then
      printf '%s\tline gone\t%s:%s no longer reads as in the table\n' "$id" "$file" "$line" > "$result"
      return
    fi
    line=$matches
  fi
  local indent
  indent=$(sed -n "${line}p" "$target" | sed -E 's/^([[:space:]]*).*/\1/')
  NEW_LINE="$indent$new" LINE_NO=$line awk '
    FNR == ENVIRON["LINE_NO"] { print ENVIRON["NEW_LINE"]; next } { print }
  ' "$root/$file" > "$target"
  if [ "$(diff "$root/$file" "$target" | grep -c '^[<>]')" -ne 2 ]; then
    printf '%s\terror\tthe change did not replace exactly one line\n' "$id" > "$result"
    return
  fi

  local rc=0
  timeout "$MUTANT_TIMEOUT" make -C "$dir" --no-print-directory BUILD=build "$test_target" > "$dir/test.log" 2>&1 || rc=$?
  if [ $rc -eq 0 ]; then
    printf '%s\tsurvived\t%s passed\n' "$id" "$test_target" > "$result"
  elif [ $rc -eq 124 ]; then
    printf '%s\ttime-out\tafter %s s\n' "$id" "$MUTANT_TIMEOUT" > "$result"
  elif grep -Eq "$FAILURE" "$dir/test.log"; then
    printf '%s\tkilled\t%s\n' "$id" "$(grep -Em1 "$FAILURE" "$dir/test.log" | cut -c1-70)" > "$result"
  else
    printf '%s\terror\texit %s without a test failure, see %s/test.log\n' "$id" "$rc" "$dir" > "$result"
  fi
}

if [ "${1:-}" = "--one" ]; then
  run_one "$2"
  exit 0
fi

# SELECTION
[ -f "$TABLE" ] || { echo "mutants: $TABLE is missing" >&2; exit 1; }
[ -f "$ENABLED" ] || { echo "mutants: $ENABLED is missing" >&2; exit 1; }
if [ $# -gt 0 ]; then
  selected=("$@")
else
  mapfile -t units < <(sed -e 's/#.*//' -e 's/[[:space:]]//g' "$ENABLED" | grep . || true)
  if [ ${#units[@]} -eq 0 ]; then
    echo "mutants: no unit is enabled in $ENABLED, so no mutant was run"
    exit 0
  fi
  mapfile -t selected < <(rows | awk -F'\t' -v list=" ${units[*]} " 'index(list, " " $2 " ") { print $1 }')
  if [ ${#selected[@]} -eq 0 ]; then
    echo "mutants: enabled units (${units[*]}) have no rows in $TABLE" >&2
    exit 1
  fi
fi

waivers=$(rows | awk -F'\t' '$10 != "" { n++ } END { print n + 0 }')
if [ "$waivers" -gt $MAX_WAIVERS ]; then
  echo "mutants: $waivers rows carry a waiver, at most $MAX_WAIVERS are allowed" >&2
  exit 1
fi

# RUN
mkdir -p "$OUT"
printf '%s\n' "${selected[@]}" | xargs -P "$MUTANT_JOBS" -I{} bash "$0" --one {}

# REPORT
bad=0
killed=0
printf '%-5s %-12s %-18s %-10s %s\n' id unit test result detail
for id in "${selected[@]}"; do
  IFS=$'\t' read -r _ unit _ _ _ _ _ test_target _ waiver < <(rows | awk -F'\t' -v id="$id" '$1 == id')
  if [ -f "$OUT/$id/result" ]; then
    IFS=$'\t' read -r _ result detail < "$OUT/$id/result"
  else
    result=error
    detail="no result written"
  fi
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    survived)
      if [ -n "$waiver" ]; then result=waived; detail=$waiver; else bad=$((bad + 1)); fi
      ;;
    *) bad=$((bad + 1)) ;;
  esac
  printf '%-5s %-12s %-18s %-10s %s\n' "$id" "$unit" "$test_target" "$result" "$detail"
done
echo "mutants: ${#selected[@]} run, $killed killed, $bad not accepted"
[ $bad -eq 0 ]
