#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# Usage: dv/mutants/run.sh [ID ...]   (all rows of the table by default)
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
work=$root/build/mutants
mkdir -p "$work"
result=$work/results.tsv
printf 'id\tresult\n' >"$result"

tail -n +2 "$table" | while IFS=$'\t' read -r id class file line old new test; do
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then continue; fi
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  (cd "$root" && git ls-files -z | xargs -0 cp --parents -t "$copy")

  # The drawn line must still read as drawn
  current=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^\s+//')
  if [ "$current" != "$old" ]; then
    printf '%s\tline gone\n' "$id" >>"$result"
    continue
  fi
  indent=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^(\s*).*/\1/')
  NEW="$indent$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split('\n')
lines[int(os.environ['LINE']) - 1] = os.environ['NEW']
open(path, 'w').write('\n'.join(lines))
PY

  if (cd "$copy" && python3 -m pytest -q -x -p no:cacheprovider "$test" >"$copy.log" 2>&1); then
    printf '%s\tsurvived\n' "$id" >>"$result"
  elif grep -q -E 'BUILD FAILED|%Error' "$copy.log"; then
    printf '%s\tno build\n' "$id" >>"$result"
  else
    printf '%s\tkilled\n' "$id" >>"$result"
  fi
done
cat "$result"
