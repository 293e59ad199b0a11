[options]
mode prove
depth 3

[engines]
smtbmc

[script]
read_slang -DFORMAL -I. dt_cdc_rot.v dt_cdc_rot_sat_prop.sv --top dt_cdc_rot_sat_prop
prep -top dt_cdc_rot_sat_prop

[files]
rtl/include/dt_params.vh
rtl/include/dt_cdc.vh
rtl/include/dt_cdc_twiddle.vh
rtl/units/dt_cdc_rot.v
formal/dt_cdc_rot_sat_prop.sv
