#!/usr/bin/env bash
# ============================================================================
# run.sh : synthesize and time modules at given sizes
# ============================================================================
# Usage: syn/run.sh MODULE:P[:ram][:unbuffered][:NAME=VALUE...][:BLACKBOX[,BLACKBOX...]] ...
set -uo pipefail
cd "$(dirname "$0")/.."
out=build/syn
mkdir -p "$out/lib"

# ---- Slow-corner libraries -------------------------------------------------------
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
nldm=$FLOW_HOME/platforms/asap7/lib/NLDM
for group in AO INVBUF OA SIMPLE; do
  for lib in "$nldm"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib.gz; do
    [ -f "$out/lib/$(basename "$lib" .gz)" ] || zcat "$lib" >"$out/lib/$(basename "$lib" .gz)"
  done
done
cp -u "$nldm"/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib "$out/lib/"
SYN_LIBS=$(ls "$out"/lib/*.lib | tr '\n' ' ')
export SYN_LIBS

# ---- Modules --------------------------------------------------------------------
# One synthesis at a time, capped at 6 GB and SYN_TIMEOUT seconds, because
# the machine is shared. Timing gets the same caps.
limit_kb=${SYN_MEM_KB:-6000000}
timeout=${SYN_TIMEOUT:-2700}
status=0
for job in "$@"; do
  IFS=: read -r top lanes option <<<"$job"
  name=${top}_p$lanes
  SYN_RAM=
  SYN_BLACKBOX=
  SYN_PARAMS=
  SYN_UNBUFFERED=
  # The register file macro stands in for the one-read one-write RAMs,
  # unbuffered times the netlist as Yosys leaves it, a NAME=VALUE option
  # overrides a parameter of the module, and any other option names
  # submodules to leave out as black boxes
  for part in ${option//:/ }; do
    if [ "$part" = ram ]; then
      name=${name}_ram
      SYN_RAM=$FLOW_HOME/platforms/asap7/lib/NLDM/fakeregfile_32x46.lib
    elif [ "$part" = unbuffered ]; then
      name=${name}_unbuf
      SYN_UNBUFFERED=1
    elif [[ $part == *=* ]]; then
      name=${name}_${part//=/}
      SYN_PARAMS="$SYN_PARAMS $part"
    else
      name=${name}_bb
      SYN_BLACKBOX="$SYN_BLACKBOX ${part//,/ }"
    fi
  done
  export SYN_TOP=$top SYN_P=$lanes SYN_OUT=$out/$name.v SYN_RAM SYN_BLACKBOX SYN_PARAMS SYN_UNBUFFERED
  label=$top${option:+:$option}
  start=$(date +%s)
  (ulimit -v "$limit_kb"; nice timeout "$timeout" yosys -q -l "$out/$name.log" -c syn/synth.tcl) >/dev/null 2>&1
  code=$?
  if [ $code -ne 0 ]; then
    reason="synthesis failed ($code)"
    [ $code -eq 124 ] && reason="synthesis timed out after $timeout s"
    printf '%s\t%s\t%s\n' "$label" "$lanes" "$reason" | tee -a "$out/summary.tsv"
    status=1
    continue
  fi
  (ulimit -v "$limit_kb"; nice timeout "$timeout" openroad -no_init -exit syn/sta.tcl) >"$out/$name.sta.log" 2>&1
  code=$?
  if [ $code -ne 0 ]; then
    reason="timing failed ($code)"
    [ $code -eq 124 ] && reason="timing timed out after $timeout s"
    printf '%s\t%s\t%s\n' "$label" "$lanes" "$reason" | tee -a "$out/summary.tsv"
    status=1
    continue
  fi
  cells=$(awk '$NF == "cells" {n = $1} END {print n}' "$out/$name.stat")
  setup=$(awk '/^worst slack/ {print $4}' "$out/$name.sta.log" | sed -n 1p)
  hold=$(awk '/^worst slack/ {print $4}' "$out/$name.sta.log" | sed -n 2p)
  tns=$(awk '/^tns/ {print $3}' "$out/$name.sta.log")
  seconds=$(($(date +%s) - start))
  if [ -z "$cells" ] || [ -z "$setup" ] || [ -z "$hold" ]; then
    printf '%s\t%s\ttiming report incomplete\n' "$label" "$lanes" | tee -a "$out/summary.tsv"
    status=1
    continue
  fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$label" "$lanes" "$cells" "$setup" "$tns" "$hold" "$seconds" \
    | tee -a "$out/summary.tsv"
  awk -v s="$setup" -v h="$hold" 'BEGIN {exit !(s < 0 || h < 0)}' && status=1
done
exit $status
