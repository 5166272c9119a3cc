[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 72

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I rtl/include -G P=8 --top sbr_cdc_bank_prop rtl/cdc/sbr_cdc.v rtl/cdc/sbr_cdc_bank.v dv/formal/sbr_cdc_bank_prop.sv
prep -top sbr_cdc_bank_prop

[files]
rtl/cdc/sbr_cdc.v rtl/cdc/sbr_cdc.v
rtl/cdc/sbr_cdc_bank.v rtl/cdc/sbr_cdc_bank.v
rtl/include/sbr_defs.vh rtl/include/sbr_defs.vh
dv/formal/sbr_cdc_bank_prop.sv dv/formal/sbr_cdc_bank_prop.sv
