[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. dt_cdc_bank.v dt_cdc_bank_prop.sv --top dt_cdc_bank_prop
prep -top dt_cdc_bank_prop
async2sync

[files]
rtl/include/dt_params.vh
rtl/units/dt_cdc_bank.v
formal/dt_cdc_bank_prop.sv
