[options]
mode prove
depth 4

[engines]
smtbmc

[script]
read_slang -DFORMAL -I. -G P=4 -G FRAME_LEN=256 -G TRAIN_LEN=16 -G PILOT_GAP=8 dt_mimo.v dt_mimo_sat_prop.sv --top dt_mimo
prep -top dt_mimo
async2sync
cutpoint t:$mul

[files]
rtl/include/dt_params.vh
rtl/include/dt_eq.vh
rtl/units/dt_mimo.v
formal/dt_mimo_sat_prop.sv
