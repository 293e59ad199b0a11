[options]
mode prove
depth 6

[engines]
smtbmc

[script]
read_slang -DFORMAL -I. -G P=4 -G FRAME_LEN=256 -G TRAIN_LEN=16 -G PILOT_GAP=8 dt_dmap.v dt_dmap_noise.v dt_dmap_scale.v dt_dmap_out.v dt_dmap_llr_prop.sv --top dt_dmap
prep -top dt_dmap
async2sync

[files]
rtl/include/dt_params.vh
rtl/include/dt_cpr.vh
rtl/include/dt_dmap.vh
rtl/units/dt_dmap.v
rtl/units/dt_dmap_noise.v
rtl/units/dt_dmap_scale.v
rtl/units/dt_dmap_out.v
formal/dt_dmap_llr_prop.sv
