-f rtl/common.f
+incdir+rtl/cdc
-GP=16
-CFLAGS -O0
rtl/cdc/sbr_cdc_pass.v
rtl/cdc/sbr_cdc_twmul.v
rtl/cdc/sbr_cdc_rot.v
rtl/cdc/sbr_cdc_sdf.v
rtl/cdc/sbr_cdc_par.v
rtl/cdc/sbr_cdc_xform.v
rtl/cdc/sbr_cdc_feed.v
rtl/cdc/sbr_cdc_bank.v
rtl/cdc/sbr_cdc_binmul.v
rtl/cdc/sbr_cdc_unload.v
rtl/cdc/sbr_cdc.v
dv/checkers/sbr_cdc_chk.sv
dv/model/common.cpp
dv/model/cdc.cpp
dv/model/cdg.cpp
dv/unit/dpi/cdc_dpi.cpp
dv/unit/cdc_p8/cdc_signal.cpp
-CFLAGS -std=c++17
dv/unit/cdc_p8/tb.sv
