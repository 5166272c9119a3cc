-f rtl/common.f
rtl/dmap/sbr_dmap_lane.v
rtl/dmap/sbr_dmap_gain.v
rtl/dmap/sbr_dmap_pack.v
rtl/dmap/sbr_dmap.v
dv/checkers/sbr_dmap_chk.sv
dv/unit/dmap_p8/tb.sv
-GP=8
