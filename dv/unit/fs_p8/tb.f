-f rtl/common.f
rtl/fs/sbr_fs_lane.v
rtl/fs/sbr_fs_corr.v
rtl/fs/sbr_fs_track.v
rtl/fs/sbr_fs_frnum.v
rtl/fs/sbr_fs.v
dv/checkers/sbr_fs_chk.sv
dv/unit/fs_p8/tb.sv
-GP=8
