[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I rtl/include -G P=2 --top sbr_tr_eb_prop rtl/tr/sbr_tr_eb.v dv/formal/sbr_tr_eb_prop.sv
prep -top sbr_tr_eb_prop

[files]
rtl/tr/sbr_tr_eb.v rtl/tr/sbr_tr_eb.v
rtl/include/sbr_defs.vh rtl/include/sbr_defs.vh
dv/formal/sbr_tr_eb_prop.sv dv/formal/sbr_tr_eb_prop.sv
