#!/usr/bin/env bash
# ============================================================================
# rot_path_equiv.sh : dt_cdc_rot_path against dt_cdc_rot at P = 4
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/syn

# Both directions, all 16 points of the 16-point stage
for conj in 0 1; do
  yosys -q -l build/syn/rot_path_equiv_$conj.log -p "
    read_slang -f rtl/dt_rx.f --top dt_cdc_rot -G P=4 -G SIZE=16 -G CONJ=$conj
    hierarchy -top dt_cdc_rot; proc; flatten; opt_clean; rename -top gold; design -stash gold
    read_slang -f rtl/dt_rx.f syn/dt_cdc_rot_path.v --top dt_cdc_rot_path -G P=4 -G SIZE=16 -G COUNT=16 -G CONJ=$conj
    hierarchy -top dt_cdc_rot_path; proc; flatten; opt_clean; rename -top gate; design -stash gate
    design -copy-from gold -as gold gold; design -copy-from gate -as gate gate
    equiv_make gold gate equiv; hierarchy -top equiv
    equiv_simple -seq 2; equiv_induct; equiv_status -assert"
  echo "CONJ=$conj equivalent"
done
