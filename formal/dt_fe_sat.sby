[options]
mode prove
depth 3

[engines]
smtbmc

[script]
read_slang -DFORMAL -I. -G P=4 -G FRAME_LEN=256 -G TRAIN_LEN=16 -G PILOT_GAP=8 dt_fe.v dt_fe_lane.v dt_fe_loop.v dt_fe_los.v dt_fe_taps.v dt_fe_tree.v dt_fe_sat_prop.sv --top dt_fe
prep -top dt_fe
async2sync

[files]
rtl/include/dt_params.vh
rtl/include/dt_fe.vh
rtl/units/dt_fe.v
rtl/units/dt_fe_lane.v
rtl/units/dt_fe_loop.v
rtl/units/dt_fe_los.v
rtl/units/dt_fe_taps.v
rtl/units/dt_fe_tree.v
formal/dt_fe_sat_prop.sv
