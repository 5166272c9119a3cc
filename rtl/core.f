-f rtl/common.f
rtl/fe/sbr_fe_sum.v
rtl/fe/sbr_fe_delay.v
rtl/fe/sbr_fe_interp.v
rtl/fe/sbr_fe_mean.v
rtl/fe/sbr_fe_lane.v
rtl/fe/sbr_fe_gs.v
rtl/fe/sbr_fe.v
rtl/tr/sbr_tr_nco.v
rtl/tr/sbr_tr_mupow.v
rtl/tr/sbr_tr_farrow.v
rtl/tr/sbr_tr_sum.v
rtl/tr/sbr_tr_lag.v
rtl/tr/sbr_tr_det_acc.v
rtl/tr/sbr_tr_det.v
rtl/tr/sbr_tr_ted.v
rtl/tr/sbr_tr_cordic.v
rtl/tr/sbr_tr_lf.v
rtl/tr/sbr_tr_eb.v
rtl/tr/sbr_tr.v
rtl/eq/sbr_eq_tree.v
rtl/eq/sbr_eq_commit.v
rtl/eq/sbr_eq_fir.v
rtl/eq/sbr_eq.v
rtl/eqa/sbr_eqa_pick.v
rtl/eqa/sbr_eqa_window.v
rtl/eqa/sbr_eqa_cma.v
rtl/eqa/sbr_eqa_grad.v
rtl/eqa/sbr_eqa_taps.v
rtl/eqa/sbr_eqa_stat.v
rtl/eqa/sbr_eqa_sing.v
rtl/eqa/sbr_eqa_shift.v
rtl/eqa/sbr_eqa_kick.v
rtl/eqa/sbr_eqa_start.v
rtl/eqa/sbr_eqa_level.v
rtl/eqa/sbr_eqa_peak.v
rtl/eqa/sbr_eqa_rebuild.v
rtl/eqa/sbr_eqa.v
rtl/foe/sbr_foe_sum.v
rtl/foe/sbr_foe_cordic.v
rtl/foe/sbr_foe_est.v
rtl/foe/sbr_foe.v
rtl/cpr/sbr_cpr_gather.v
rtl/cpr/sbr_cpr_bps_metric.v
rtl/cpr/sbr_cpr_bps_phase.v
rtl/cpr/sbr_cpr_bps_fine.v
rtl/cpr/sbr_cpr_bps.v
rtl/cpr/sbr_cpr_cmt.v
rtl/cpr/sbr_cpr_pilot.v
rtl/cpr/sbr_cpr_slip.v
rtl/cpr/sbr_cpr_unwrap.v
rtl/cpr/sbr_cpr_hold.v
rtl/cpr/sbr_cpr_derot.v
rtl/cpr/sbr_cpr.v
rtl/fs/sbr_fs_lane.v
rtl/fs/sbr_fs_corr.v
rtl/fs/sbr_fs_track.v
rtl/fs/sbr_fs_frnum.v
rtl/fs/sbr_fs.v
rtl/dmap/sbr_dmap_lane.v
rtl/dmap/sbr_dmap_gain.v
rtl/dmap/sbr_dmap_pack.v
rtl/dmap/sbr_dmap.v
rtl/ctl/sbr_ctl_axil.v
rtl/ctl/sbr_ctl_regs.v
rtl/ctl/sbr_ctl_frame.v
rtl/ctl/sbr_ctl_commit.v
rtl/ctl/sbr_ctl_seq.v
rtl/ctl/sbr_ctl_snr.v
rtl/ctl/sbr_ctl_mon.v
rtl/ctl/sbr_ctl.v
rtl/top/sbr_top.v
