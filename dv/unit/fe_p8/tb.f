-f rtl/common.f
rtl/fe/sbr_fe_sum.v
rtl/fe/sbr_fe_lane.v
rtl/fe/sbr_fe_gs.v
rtl/fe/sbr_fe.v
dv/checkers/sbr_fe_chk.sv
dv/unit/fe_p8/tb.sv
-GP=8
