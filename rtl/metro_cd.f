+incdir+rtl/cdc
rtl/cdc/sbr_cdc_pass.v
rtl/cdc/sbr_cdc_twmul.v
rtl/cdc/sbr_cdc_rot.v
rtl/cdc/sbr_cdc_sdf.v
rtl/cdc/sbr_cdc_par.v
rtl/cdc/sbr_cdc_xform.v
rtl/cdc/sbr_cdc_feed.v
rtl/cdc/sbr_cdc_bank.v
rtl/cdc/sbr_cdc_binmul.v
rtl/cdc/sbr_cdc_unload.v
rtl/cdc/sbr_cdc.v
rtl/cdg/sbr_cdg.v
