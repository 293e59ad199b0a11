#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw mutant lines and faults into the table
# ============================================================================
# Usage: dv/mutants/draw.sh COUNT SEED  (appends rows to dv/mutants/table.tsv)
set -euo pipefail
cd "$(dirname "$0")/../.."
count=${1:-30}
seed=${2:-dittany}
table=dv/mutants/table.tsv

# Fault operators, tried in this order on the drawn line
operators=(
  ' == | != '
  ' != | == '
  ' && | || '
  ' || | && '
  ' + | - '
  ' - | + '
  ' >= | > '
  ' > | >= '
  ' < | >= '
  ' & | | '
  ' | | & '
  "1'b1|1'b0"
  "1'b0|1'b1"
  ' ~| '
  ' !| '
)

# Candidate lines: code lines of the units holding one of the operators
candidates=$(mktemp)
grep -n -H -E "( == | != | && | \|\| | \+ | - | >= | > | < | & | \| |1'b1|1'b0| ~| !)" rtl/units/*.v \
  | grep -v -E '^[^:]+:[0-9]+:\s*(//|`|localparam|parameter|input|output|wire \[|reg \[)' \
  | grep -v -E '\bfor \(' >"$candidates" || true

# Control lines are the control unit's, or those naming control state
control_re='dt_ctl|valid|state|_en\b|lock|req|ack|count|cnt|tag|sel|busy|done|flag|open|abort|last|start'
grep -E "$control_re" "$candidates" >"$candidates.ctl" || true
grep -v -E "$control_re" "$candidates" >"$candidates.dat" || true

half=$((count / 2))
random_source() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }
picked=$(mktemp)
{
  shuf -n "$half" --random-source=<(random_source) "$candidates.ctl" | sed 's/^/control\t/'
  shuf -n "$((count - half))" --random-source=<(random_source) "$candidates.dat" | sed 's/^/data\t/'
} >"$picked"

[ -f "$table" ] || printf 'id\tclass\tfile\tline\told\tnew\ttest\n' >"$table"
next=$(($(wc -l <"$table")))
while IFS=$'\t' read -r class rest; do
  file=${rest%%:*}
  rest=${rest#*:}
  line=${rest%%:*}
  text=${rest#*:}
  for op in "${operators[@]}"; do
    old=${op%%|*}
    new=${op#*|}
    if [[ "$text" == *"$old"* ]]; then
      unit=$(basename "$file" .v | sed -E 's/^dt_([a-z]+).*/\1/')
      case $unit in
        cdc|cdg|fft) test=dv/tests/test_cdc_unit.py ;;
        mimo|eqa) test=dv/tests/test_eq_unit.py ;;
        ctl) test=dv/tests/test_top_apb.py ;;
        *) test=dv/tests/test_top_e2e.py ;;
      esac
      trimmed=$(printf '%s' "$text" | sed -E 's/^\s+//')
      printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$class" "$file" "$line" \
        "$trimmed" "${trimmed/"$old"/"$new"}" "$test" >>"$table"
      next=$((next + 1))
      break
    fi
  done
done <"$picked"
rm -f "$candidates" "$candidates.ctl" "$candidates.dat" "$picked"
