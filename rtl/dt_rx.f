+incdir+rtl/include
rtl/common/dt_ram_1p.v
rtl/common/dt_ram_1r1w.v
rtl/common/dt_rst_sync.v
rtl/units/dt_cdc.v
rtl/units/dt_cdc_bank.v
rtl/units/dt_cdc_bfly.v
rtl/units/dt_cdc_fft.v
rtl/units/dt_cdc_ifft.v
rtl/units/dt_cdc_rot.v
rtl/units/dt_cde.v
rtl/units/dt_cde_ramp_rom.v
rtl/units/dt_cde_tone.v
rtl/units/dt_cde_tree.v
rtl/units/dt_cdg.v
rtl/units/dt_cdg_cordic.v
rtl/units/dt_cpr.v
rtl/units/dt_cpr_bps.v
rtl/units/dt_cpr_bps_grid.v
rtl/units/dt_cpr_bps_min.v
rtl/units/dt_cpr_bps_phase.v
rtl/units/dt_cpr_confirm.v
rtl/units/dt_cpr_phasor.v
rtl/units/dt_cpr_perr.v
rtl/units/dt_cpr_pilot.v
rtl/units/dt_cpr_slip.v
rtl/units/dt_cpr_unwrap.v
rtl/units/dt_cpr_vv.v
rtl/units/dt_ctl.v
rtl/units/dt_ctl_regs.v
rtl/units/dt_ctl_seq.v
rtl/units/dt_ctl_mon.v
rtl/units/dt_ctl_dgd.v
rtl/units/dt_ctl_snap.v
rtl/units/dt_dmap.v
rtl/units/dt_dmap_noise.v
rtl/units/dt_dmap_scale.v
rtl/units/dt_dmap_out.v
rtl/units/dt_eqa.v
rtl/units/dt_eqa_cent.v
rtl/units/dt_eqa_cma.v
rtl/units/dt_eqa_ctr.v
rtl/units/dt_eqa_dd.v
rtl/units/dt_eqa_det.v
rtl/units/dt_eqa_det_cordic.v
rtl/units/dt_eqa_energy.v
rtl/units/dt_eqa_grad.v
rtl/units/dt_eqa_sing.v
rtl/units/dt_eqa_tap.v
rtl/units/dt_eqa_upd.v
rtl/units/dt_fe.v
rtl/units/dt_fe_lane.v
rtl/units/dt_fe_loop.v
rtl/units/dt_fe_los.v
rtl/units/dt_fe_taps.v
rtl/units/dt_fe_tree.v
rtl/units/dt_foe.v
rtl/units/dt_foe_coarse.v
rtl/units/dt_foe_fine.v
rtl/units/dt_foe_lanes.v
rtl/units/dt_foe_sincos_rom.v
rtl/units/dt_fsync.v
rtl/units/dt_fsync_heap.v
rtl/units/dt_fsync_quad.v
rtl/units/dt_fsync_lag.v
rtl/units/dt_fsync_srch.v
rtl/units/dt_fsync_ts.v
rtl/units/dt_mimo.v
rtl/units/dt_tr.v
rtl/units/dt_tr_atan_rom.v
rtl/units/dt_tr_cordic.v
rtl/units/dt_tr_det.v
rtl/units/dt_tr_farrow.v
rtl/units/dt_tr_loop.v
rtl/units/dt_tr_tone.v
rtl/units/dt_tr_weight_rom.v
rtl/dt_rx.v
