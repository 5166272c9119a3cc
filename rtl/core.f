-f rtl/common.f
rtl/fe/sbr_fe_sum.v
rtl/fe/sbr_fe_lane.v
rtl/fe/sbr_fe_gs.v
rtl/fe/sbr_fe.v
rtl/tr/sbr_tr_nco.v
rtl/tr/sbr_tr_mupow.v
rtl/tr/sbr_tr_farrow.v
rtl/tr/sbr_tr_sum.v
rtl/tr/sbr_tr_ted.v
rtl/tr/sbr_tr_cordic.v
rtl/tr/sbr_tr_lf.v
rtl/tr/sbr_tr_eb.v
rtl/tr/sbr_tr.v
rtl/eq/sbr_eq.v
rtl/eqa/sbr_eqa.v
rtl/foe/sbr_foe.v
rtl/cpr/sbr_cpr.v
rtl/fs/sbr_fs.v
rtl/dmap/sbr_dmap.v
rtl/ctl/sbr_ctl.v
rtl/top/sbr_top.v
