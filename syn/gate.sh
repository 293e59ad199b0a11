#!/usr/bin/env bash
# ============================================================================
# gate.sh : gate netlist of the P = 4 top, one unit per run
# ============================================================================
set -uo pipefail
cd "$(dirname "$0")/.."
work=build/gate
rm -rf "$work/units" "$work/dt_rx_p4.v"
mkdir -p "$work/units"

# The whole top in one Yosys run needs more memory than the shared machine
# allows, so each unit of dt_rx is synthesized in its own run. Runs share
# GATE_MEM_KB between GATE_JOBS at a time, and a unit that fails is run
# again alone with all of it, because most failures there are for memory.
limit_kb=${GATE_MEM_KB:-7000000}
jobs=${GATE_JOBS:-2}

synthesize() {
  local step=$1 unit=$2 limit=$3 name
  name=${unit##*.}
  (ulimit -v "$limit"
   GATE_STEP=$step GATE_UNIT=$unit /usr/bin/time -f "%e %M" -o "$work/units/$name.time" \
     nice yosys -q -l "$work/units/$name.log" -c syn/gate.tcl) >/dev/null 2>&1
  echo $? >"$work/units/$name.status"
}
export -f synthesize
export work

# ---- Elaboration -----------------------------------------------------------------
synthesize read read "$limit_kb"
if [ "$(cat "$work/units/read.status")" != 0 ] || [ ! -s "$work/units.txt" ]; then
  echo "elaboration failed, see $work/units/read.log"
  exit 1
fi

# ---- Units and top -----------------------------------------------------------------
xargs -a "$work/units.txt" -P "$jobs" -n 1 bash -c \
  'synthesize unit "$1" '$((limit_kb / jobs)) _
for unit in $(cat "$work/units.txt"); do
  name=${unit##*.}
  [ "$(cat "$work/units/$name.status")" = 0 ] || synthesize unit "$unit" "$limit_kb"
done
synthesize top dt_rx "$limit_kb"

# ---- Netlist and figures -----------------------------------------------------------
status=0
total=0
units=0
printf '%-10s %-7s %10s %9s %9s\n' run status cells seconds peak_MB | tee "$work/summary.txt"
for unit in dt_rx $(cat "$work/units.txt"); do
  name=${unit##*.}
  code=$(cat "$work/units/$name.status")
  cells=$(python3 -c "import json, sys; print(json.load(open(sys.argv[1]))['design']['num_cells'])" \
    "$work/units/$name.json" 2>/dev/null)
  # A failed command puts its exit line ahead of the figures
  read -r seconds peak_kb < <(tail -1 "$work/units/$name.time" 2>/dev/null)
  printf '%-10s %-7s %10s %9s %9s\n' "$name" "$code" "${cells:-none}" "${seconds:-none}" \
    "$(( ${peak_kb:-0} / 1024 ))" | tee -a "$work/summary.txt"
  if [ "$code" != 0 ] || [ -z "$cells" ] || [ ! -s "$work/units/$name.v" ]; then
    status=1
    continue
  fi
  total=$((total + cells))
  [ "$name" = dt_rx ] || units=$((units + 1))
  cat "$work/units/$name.v" >>"$work/dt_rx_p4.v"
done

# The top's count holds each unit once as a black box
echo "total cells $((total - units))" | tee -a "$work/summary.txt"
if [ $status -ne 0 ]; then
  rm -f "$work/dt_rx_p4.v"
  echo "synthesis failed, see $work/units/*.log"
fi
exit $status
