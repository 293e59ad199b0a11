#!/usr/bin/env bash
# ============================================================================
# pnr.sh : lay out one module with the OpenROAD flow
# ============================================================================
# Usage: syn/pnr.sh MODULE:P[:NAME=VALUE...]
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
PYTHON=${PYTHON:-python3}

IFS=: read -r module lanes option <<<"$1"
name=${module}_p$lanes
params=
for part in ${option//:/ }; do
  name=${name}_${part//=/}
  params="$params ${part/=/ }"
done
work=$root/build/pnr/$name
mkdir -p "$work"
flow=(DESIGN_CONFIG="$root/syn/config.mk" MODULE="$module" PNR_P="$lanes"
      PNR_PARAMS="$params" WORK_HOME="$work")

# ---- Flow, corner timing, figures and reset check --------------------------------
# Each step's output goes to its own log. The first failing step names the
# job's result in the summary.
step() {
  local label=$1
  shift
  if ! "$@" >"$work/$label.log" 2>&1; then
    printf '%s\t%s\t%s failed, see %s\n' "$module${option:+:$option}" "$lanes" "$label" \
      "${work#"$root"/}/$label.log" | tee -a build/pnr/failed.tsv
    exit 1
  fi
}
step synth make -C "$FLOW_HOME" "${flow[@]}" synth

# A layout needs about 18 GB of memory at 60,000 cells. A module past
# PNR_MAX_CELLS fails here rather than taking the machine's memory.
max_cells=${PNR_MAX_CELLS:-60000}
cells=$(awk '$NF == "cells" {print $1; exit}' "$work/reports/asap7/$module/base/synth_stat.txt")
if [ -z "$cells" ] || [ "$cells" -gt "$max_cells" ]; then
  printf '%s\t%s\ttoo large to lay out here: %s cells after synthesis, limit %s\n' \
    "$module${option:+:$option}" "$lanes" "${cells:-unknown}" "$max_cells" | tee -a build/pnr/failed.tsv
  exit 1
fi
step flow make -C "$FLOW_HOME" "${flow[@]}"
step corners make -C "$FLOW_HOME" "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_sta.tcl" \
  RUN_LOG_NAME_STEM=pnr_sta
step report "$PYTHON" syn/pnr_report.py "$work" "$module" "$lanes"
step reset "$PYTHON" dv/gate/reset_check.py "$module" \
  "$work/results/asap7/$module/base/6_final.v" "$work/gate"
printf '%s\t%s\tpassed\n' "$module${option:+:$option}" "$lanes"
