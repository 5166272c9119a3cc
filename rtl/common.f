+incdir+rtl/include
+incdir+rtl/common
+incdir+rtl/eqa
rtl/common/sbr_rst_sync.v
rtl/common/sbr_ram_sp.v
rtl/common/sbr_ram_1r1w.v
rtl/common/sbr_sat.v
rtl/common/sbr_cmul.v
rtl/common/sbr_sincos.v
