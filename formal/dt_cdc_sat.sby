[options]
mode prove
depth 2

[engines]
smtbmc

[script]
read_slang -DFORMAL -I. -G P=4 -G FRAME_LEN=256 -G TRAIN_LEN=16 -G PILOT_GAP=8 dt_cdc.v dt_cdc_bank.v dt_cdc_bfly.v dt_cdc_fft.v dt_cdc_ifft.v dt_cdc_rot.v dt_cdc_sat_chk.sv dt_cdc_sat_bind.sv --top dt_cdc
prep -top dt_cdc
async2sync

[files]
rtl/include/dt_params.vh
rtl/include/dt_cdc.vh
rtl/include/dt_cdc_twiddle.vh
rtl/units/dt_cdc.v
rtl/units/dt_cdc_bank.v
rtl/units/dt_cdc_bfly.v
rtl/units/dt_cdc_fft.v
rtl/units/dt_cdc_ifft.v
rtl/units/dt_cdc_rot.v
dv/checkers/dt_cdc_sat_chk.sv
formal/dt_cdc_sat_bind.sv
