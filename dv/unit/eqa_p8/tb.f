-f rtl/common.f
+incdir+dv/unit/eqa_common
rtl/eq/sbr_eq_tree.v
rtl/eq/sbr_eq_commit.v
rtl/eq/sbr_eq_fir.v
rtl/eq/sbr_eq.v
rtl/eqa/sbr_eqa_pick.v
rtl/eqa/sbr_eqa_window.v
rtl/eqa/sbr_eqa_cma.v
rtl/eqa/sbr_eqa_grad.v
rtl/eqa/sbr_eqa_taps.v
rtl/eqa/sbr_eqa_level.v
rtl/eqa/sbr_eqa_peak.v
rtl/eqa/sbr_eqa_stat.v
rtl/eqa/sbr_eqa_sing.v
rtl/eqa/sbr_eqa_shift.v
rtl/eqa/sbr_eqa.v
dv/checkers/sbr_eq_chk.sv
dv/checkers/sbr_eqa_chk.sv
dv/model/common.cpp
dv/model/eqa.cpp
dv/unit/dpi/eqa_dpi.cpp
-CFLAGS -std=c++17
dv/unit/dpi/eqa_model_check.sv
dv/unit/eqa_p8/tb.sv
-GP=8
-GNTAPS=15
-fno-inline
-CFLAGS -O0
