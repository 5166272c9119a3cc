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
dv/top/channel/channel.cpp
dv/top/channel/frame.cpp
dv/top/channel/fft.cpp
dv/unit/tr_campus_p8/campus_source.cpp
dv/model/common.cpp
dv/model/tr.cpp
dv/unit/dpi/tr_dpi.cpp
dv/unit/tr_campus_p8/tb.sv
-GP=8
-CFLAGS -std=c++17
