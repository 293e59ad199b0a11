#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# Usage: dv/mutants/run.sh [-j JOBS] [-t] [ID ...]   (all rows of the table by default)
#   -t  no baseline for a test that make test runs unchanged, see below
set -uo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/table.tsv
work=$root/build/mutants
limit=${MUTANT_TIMEOUT:-1800}
jobs=1
beside_test=0
while [ $# -gt 0 ]; do
  case $1 in
    -j) jobs=$2; shift 2 ;;
    -t) beside_test=1; shift ;;
    *) break ;;
  esac
done
selected=" $* "

rm -rf "$work/tree" "$work/done" "$work/lines" "$work/proofs" "$work/claim" "$work"/slot*
mkdir -p "$work/tree" "$work/done" "$work/logs" "$work/lines" "$work/proofs" "$work/claim"

# Compiler cache for the testbench builds, when it is installed
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache CCACHE_DIR=$work/ccache CCACHE_BASEDIR=$work CCACHE_MAXSIZE=4G
  export CCACHE_SLOPPINESS=pch_defines,time_macros,include_file_mtime,include_file_ctime
fi

# ---- Snapshot ----------------------------------------------------------------
# Tracked files and new files that are not ignored, as they stand in the work
# tree, because the file lists can name sources that are not committed yet.
(cd "$root" && git ls-files -z -c -o --exclude-standard | xargs -0 cp --parents -t "$work/tree")
{
  printf 'commit\t%s\n' "$(git -C "$root" rev-parse HEAD)"
  printf 'changed files\t%s\n' "$(git -C "$root" status --porcelain | wc -l)"
} >"$work/snapshot.txt"

# Each row carries the commit it was drawn at, from the draw's comment line.
# Selected rows keep the order of the command line, so that the longest can be
# named first.
rows=$(awk -F'\t' -v s="$selected" '
  /^# Drawn by / { commit = $0; sub(/.* at commit /, "", commit); next }
  /^(#|id\t)/ { next }
  s == "  " || index(s, " " $1 " ") { print $0 "\t" commit }' "$table")
[ -n "$rows" ] || { echo "run.sh: no rows selected" >&2; exit 1; }
if [ "$selected" != "  " ]; then
  ordered=
  for id in $selected; do
    row=$(printf '%s\n' "$rows" | awk -F'\t' -v id="$id" '$1 == id')
    [ -n "$row" ] || { echo "run.sh: no row $id" >&2; exit 1; }
    ordered+=$row$'\n'
  done
  rows=${ordered%$'\n'}
fi

# A copy builds when the unit that holds the mutated file elaborates at P = 16
unit_top() { basename "$1" .v | sed -E 's/^(dt_[a-z]+).*/\1/'; }
elaborates() {
  local top
  top=$(unit_top "$2")
  (cd "$1" && timeout 600 verilator --lint-only -Wno-fatal -Wno-lint -Wno-style \
    -Irtl/include -Irtl/common -y rtl/units -GP=16 --top-module "$top" "rtl/units/$top.v") \
    >"$3" 2>&1
}

# Result of one pytest run: survived, killed, timeout or error
verdict() {
  local code=$1 log=$2
  if [ "$code" -eq 124 ] || [ "$code" -eq 137 ] \
    || grep -q -E 'wall-clock time-out|TimeoutExpired' "$log"; then
    echo timeout
  elif grep -q -E 'build failed|BuildError' "$log"; then
    echo "no build"
  elif [ "$code" -eq 0 ] && grep -q -E '[0-9]+ passed' "$log" \
    && ! grep -q -E '[0-9]+ (skipped|deselected)' "$log"; then
    echo survived
  elif [ "$code" -eq 1 ]; then
    echo killed
  else
    echo error
  fi
}

run_test() {
  local copy=$1 test=$2 log=$3 code
  (cd "$copy" && timeout --kill-after=30 "$limit" python3 -m pytest -q -x -rA \
    -p no:cacheprovider "$test") </dev/null >"$log" 2>&1
  code=$?
  verdict "$code" "$log"
}

# ---- Equivalence proofs ----------------------------------------------------------
# A row whose test is eqy:FUNCTION or sby:PROOF is proved equivalent between
# the unmutated tree and the mutated copy, by function_eqy.py or miter_sby.py.
# A proof that fails, errs or runs out of time leaves the row unproved.
is_proof() { case $1 in eqy:* | sby:*) return 0 ;; *) return 1 ;; esac; }

run_proof() {
  local id=$1 file=$2 test=$3 copy=$4 log=$5 code
  case $test in
    eqy:*)
      timeout --kill-after=30 "$limit" python3 "$root/dv/mutants/function_eqy.py" "$file" \
        "${test#eqy:}" "$work/tree" "$copy" "$work/proofs/$id" </dev/null >"$log" 2>&1
      ;;
    sby:*)
      timeout --kill-after=30 "$limit" python3 "$root/dv/mutants/miter_sby.py" "${test#sby:}" \
        "$work/tree" "$copy" "$work/proofs/$id" </dev/null >"$log" 2>&1
      ;;
  esac
  code=$?
  if [ "$code" -eq 0 ]; then
    echo proved
  else
    echo "not proved"
  fi
}

# ---- Tests that make test runs ---------------------------------------------------
# With -t a test has no baseline here when make test, which runs beside this
# script in CI, collects exactly the same cases from the same tree and none of
# them is an expected failure. A test that fails unmutated then fails make test
# and so the CI run, so no kill can pass on a broken test.
in_make_test() {
  (cd "$work/tree" && python3 - "$1" <<'PY'
import sys
import pytest


class Cases:
    def __init__(self):
        self.ids = []
        self.expected_failures = 0

    def pytest_collection_finish(self, session):
        for item in session.items:
            self.ids.append(item.nodeid)
            if item.get_closest_marker("xfail"):
                self.expected_failures += 1


def collect(extra):
    cases = Cases()
    code = pytest.main(["--collect-only", "-q", "-p", "no:cacheprovider"] + extra + [sys.argv[1]],
                       plugins=[cases])
    return code, cases


plain_code, plain = collect([])
test_code, test = collect(["-m", "not sweep and not gate"])
same = plain_code == 0 and test_code == 0 and plain.ids and plain.ids == test.ids
sys.exit(0 if same and plain.expected_failures == 0 else 1)
PY
  ) >/dev/null 2>&1
}

# ---- Baseline ------------------------------------------------------------------
# Every unit must elaborate and every test named by a selected row must pass
# on the unmutated copy, or the rows that need it are not run.
for file in $(printf '%s\n' "$rows" | cut -f3 | sort -u); do
  top=$(unit_top "$file")
  [ -f "$work/done/unit_$top" ] && continue
  if elaborates "$work/tree" "$file" "$work/logs/base_$top.log"; then
    echo ok >"$work/done/unit_$top"
  else
    echo failed >"$work/done/unit_$top"
  fi
done

# The baseline tests run one after another in the first slot, so that they
# share its testbench builds and fill the compiler cache for the mutants.
tests=$(printf '%s\n' "$rows" | cut -f7 | grep -v -E '^(eqy|sby):' | sort -u)
rm -rf "$work/slot1"
cp -a "$work/tree" "$work/slot1"
index=0
while IFS= read -r test; do
  [ -n "$test" ] || continue
  index=$((index + 1))
  start=$(date +%s)
  if [ "$beside_test" -eq 1 ] && in_make_test "$test"; then
    printf '%s\t%s\t%s\n' "$test" "in make test" "$(($(date +%s) - start))" >"$work/done/base$index"
    continue
  fi
  result=$(run_test "$work/slot1" "$test" "$work/logs/base$index.log")
  [ "$result" = survived ] && result=passed
  printf '%s\t%s\t%s\n' "$test" "$result" "$(($(date +%s) - start))" >"$work/done/base$index"
done <<<"$tests"
cat "$work"/done/base* >"$work/baseline.tsv" 2>/dev/null || : >"$work/baseline.tsv"

# ---- Mutants ---------------------------------------------------------------------
mutate() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 copy=$7 drawn=$8 at base
  if [ "$(cat "$work/done/unit_$(unit_top "$file")")" != ok ]; then
    echo "not run, unit does not elaborate unmutated"
    return
  fi
  base=$(awk -F'\t' -v t="$test" '$1 == t {print $2}' "$work/baseline.tsv")
  if ! is_proof "$test" && [ "$base" != passed ] && [ "$base" != "in make test" ]; then
    echo "not run, test fails unmutated"
    return
  fi
  # Only the sources are refreshed, so that the slot keeps its builds
  cp -a "$work/tree/." "$copy/"

  # The drawn line is found by its text. Where the text occurs more than once,
  # the occurrence of the same rank as at the draw is taken, and the one
  # nearest to the drawn number when the count of occurrences has changed.
  at=$(git -C "$root" show "$drawn:$file" 2>/dev/null | OLD="$old" awk -v want="$line" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
    text == ENVIRON["OLD"] { count++; if (NR <= want) rank = count }
    END { print count + 0, rank + 0 }' | {
      read -r then rank
      OLD="$old" awk -v want="$line" -v then="$then" -v rank="$rank" '
        { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text) }
        text == ENVIRON["OLD"] {
          count++; if (count == rank) ranked = NR
          d = NR - want; if (d < 0) d = -d; if (best == "" || d < bd) { best = NR; bd = d } }
        END { print (count == then && ranked != "") ? ranked : best }' "$copy/$file"
    })
  if [ -z "$at" ]; then
    echo "line gone"
    return
  fi
  echo "$at" >"$work/lines/$id"
  NEW="$new" OLD="$old" LINE="$at" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
with open(path) as handle:
    lines = handle.read().split('\n')
index = int(os.environ['LINE']) - 1
indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ['NEW']
with open(path, 'w') as handle:
    handle.write('\n'.join(lines))
PY

  if ! elaborates "$copy" "$file" "$work/logs/$id.build.log"; then
    echo "no build"
    return
  fi
  if is_proof "$test"; then
    run_proof "$id" "$file" "$test" "$copy" "$work/logs/$id.log"
  else
    run_test "$copy" "$test" "$work/logs/$id.log"
  fi
}

# Each slot takes the next row not yet claimed, in the order of the rows, and
# runs it in its own fixed folder, so the testbench build and the compiler
# cache recompile only what a mutant changed.
for slot in $(seq 1 "$jobs"); do
  (
    copy=$work/slot$slot
    [ -d "$copy" ] || cp -a "$work/tree" "$copy"
    printf '%s\n' "$rows" \
      | while IFS=$'\t' read -r id class file line old new test drawn; do
        mkdir "$work/claim/$id" 2>/dev/null || continue
        start=$(date +%s)
        result=$(mutate "$id" "$file" "$line" "$old" "$new" "$test" "$copy" "$drawn")
        printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$result" "$(($(date +%s) - start))" "$test" \
          "$(cat "$work/lines/$id" 2>/dev/null || echo -)" >"$work/done/$id"
      done
  ) &
done
wait

{
  printf 'id\tresult\tseconds\ttest\tline\n'
  cat "$work"/done/M*
} >"$work/results.tsv"
printf 'baseline:\n'
cat "$work/baseline.tsv"
printf '\n'
cat "$work/results.tsv"

# ---- Verdict ---------------------------------------------------------------------
# A row passes when it is killed or proved equivalent, or when it survives and
# is listed as waived, and at most two rows are waived. A time-out, an error,
# an unproved row or a row left unrun fails.
waivers=$root/dv/mutants/waivers.tsv
waived=$(grep -c -P '^M\d+\twaived\t\S' "$waivers" || true)
status=0
if [ "$waived" -gt 2 ]; then
  echo "run.sh: $waived rows are waived, at most 2 may be" >&2
  status=1
fi
while IFS=$'\t' read -r id result _; do
  case $result in
    killed | proved) ;;
    "no build" | "line gone") echo "$id: $result, the row leaves the table" ;;
    survived)
      if grep -q -P "^$id\twaived\t\S" "$waivers"; then
        echo "$id: survived, $(grep -P "^$id\t" "$waivers" | cut -f2)"
      else
        echo "$id: SURVIVED" >&2
        status=1
      fi
      ;;
    *)
      echo "$id: $result" >&2
      status=1
      ;;
  esac
done < <(tail -n +2 "$work/results.tsv")
exit $status
