rtl/cdc/sbr_cdc.v
rtl/cdg/sbr_cdg.v
