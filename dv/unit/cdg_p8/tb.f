-f rtl/common.f
rtl/cdg/sbr_cdg.v
dv/checkers/sbr_cdg_chk.sv
dv/unit/cdg_p8/tb.sv
-GP=8
