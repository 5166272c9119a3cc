-f rtl/common.f
rtl/ctl/sbr_ctl_axil.v
rtl/ctl/sbr_ctl_regs.v
rtl/ctl/sbr_ctl_frame.v
rtl/ctl/sbr_ctl_commit.v
rtl/ctl/sbr_ctl_seq.v
rtl/ctl/sbr_ctl_snr.v
rtl/ctl/sbr_ctl_mon.v
rtl/ctl/sbr_ctl.v
dv/checkers/sbr_ctl_chk.sv
dv/model/common.cpp
dv/model/ctl.cpp
dv/model/ctl_unit.cpp
dv/unit/dpi/ctl_dpi.cpp
-CFLAGS -std=c++17
-GSEND_RESET=1
dv/unit/ctl_p8/tb.sv
