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
dv/model/common.cpp
dv/model/tr.cpp
dv/unit/dpi/tr_dpi.cpp
dv/unit/tr_p8/tr_source.cpp
-CFLAGS -std=c++17
dv/unit/tr_p8/tb.sv
