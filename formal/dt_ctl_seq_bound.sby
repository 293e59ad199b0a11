[options]
mode prove
depth 8

[engines]
smtbmc

[script]
read_slang -DFORMAL -I. dt_ctl_seq.v dt_ctl_seq_bound.sv --top dt_ctl_seq_bound
prep -top dt_ctl_seq_bound
async2sync

[files]
rtl/include/dt_params.vh
rtl/include/dt_regs.vh
rtl/include/dt_ctl.vh
rtl/units/dt_ctl_seq.v
formal/dt_ctl_seq_bound.sv
