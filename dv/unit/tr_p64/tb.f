-GP=64
-CFLAGS -O0
-f rtl/common.f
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
dv/checkers/sbr_tr_chk.sv
dv/unit/tr_p8/tr_model.cpp
dv/unit/tr_p8/tb.sv
