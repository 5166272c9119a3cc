-f rtl/common.f
rtl/eq/sbr_eq_tree.v
rtl/eq/sbr_eq_commit.v
rtl/eq/sbr_eq_fir.v
rtl/eq/sbr_eq.v
dv/checkers/sbr_eq_chk.sv
dv/unit/eq_p8/tb.sv
-GP=16
-GNTAPS=15
-GSEED=7
-GNCYCLES=5000
-fno-inline
-CFLAGS -O0
