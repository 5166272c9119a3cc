-f rtl/common.f
rtl/foe/sbr_foe_sum.v
rtl/foe/sbr_foe_cordic.v
rtl/foe/sbr_foe_est.v
rtl/foe/sbr_foe.v
dv/checkers/sbr_foe_chk.sv
dv/unit/foe_p8/tb.sv
-GP=8
