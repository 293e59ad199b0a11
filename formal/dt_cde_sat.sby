[options]
mode prove
depth 7

[engines]
smtbmc

[script]
read_slang -DFORMAL -I. -G P=4 -G FRAME_LEN=256 -G TRAIN_LEN=16 -G PILOT_GAP=8 dt_ram_1p.v dt_cde.v dt_cde_ramp_rom.v dt_cde_tone.v dt_cde_tree.v dt_sat_prop.sv dt_cde_sat_bind.sv --top dt_cde
prep -top dt_cde
async2sync
cutpoint t:$mul w:result_n_ext %co1 %d

[files]
rtl/include/dt_params.vh
rtl/include/dt_cde.vh
rtl/include/dt_cde_bias.vh
rtl/common/dt_ram_1p.v
rtl/units/dt_cde.v
rtl/units/dt_cde_ramp_rom.v
rtl/units/dt_cde_tone.v
rtl/units/dt_cde_tree.v
formal/dt_sat_prop.sv
formal/dt_cde_sat_bind.sv
