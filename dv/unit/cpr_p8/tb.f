-f rtl/common.f
rtl/cpr/sbr_cpr_gather.v
rtl/cpr/sbr_cpr_bps_metric.v
rtl/cpr/sbr_cpr_bps_phase.v
rtl/cpr/sbr_cpr_bps_fine.v
rtl/cpr/sbr_cpr_bps.v
rtl/cpr/sbr_cpr_cmt.v
rtl/cpr/sbr_cpr_pilot.v
rtl/cpr/sbr_cpr_slip.v
rtl/cpr/sbr_cpr_unwrap.v
rtl/cpr/sbr_cpr_hold.v
rtl/cpr/sbr_cpr_derot.v
rtl/cpr/sbr_cpr.v
dv/checkers/sbr_cpr_chk.sv
dv/model/common.cpp
dv/model/cpr.cpp
dv/unit/dpi/cpr_dpi.cpp
-CFLAGS -std=c++17
dv/unit/dpi/cpr_model_check.sv
dv/unit/cpr_p8/tb.sv
-GP=8
--unroll-count 4
