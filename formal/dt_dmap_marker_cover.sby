[options]
mode cover
depth 40

[engines]
smtbmc

[script]
read_slang -DFORMAL -I. dt_dmap.v dt_dmap_noise.v dt_dmap_scale.v dt_dmap_out.v dt_dmap_marker_prop.sv --top dt_dmap_marker_prop
prep -flatten -top dt_dmap_marker_prop
async2sync

[files]
rtl/include/dt_params.vh
rtl/include/dt_cpr.vh
rtl/include/dt_dmap.vh
rtl/units/dt_dmap.v
rtl/units/dt_dmap_noise.v
rtl/units/dt_dmap_scale.v
rtl/units/dt_dmap_out.v
formal/dt_dmap_marker_prop.sv
