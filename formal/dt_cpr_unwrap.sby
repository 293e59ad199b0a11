[options]
mode prove
depth 8

[engines]
smtbmc

[script]
read_slang -DFORMAL -I. dt_cpr_unwrap.v dt_cpr_unwrap_prop.sv --top dt_cpr_unwrap_prop
prep -top dt_cpr_unwrap_prop
async2sync

[files]
rtl/include/dt_params.vh
rtl/include/dt_cpr.vh
rtl/units/dt_cpr_unwrap.v
formal/dt_cpr_unwrap_prop.sv
