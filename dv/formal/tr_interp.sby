[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I rtl/include -G P=2 --top sbr_tr_interp_prop rtl/tr/sbr_tr_nco.v rtl/tr/sbr_tr_mupow.v dv/formal/sbr_tr_interp_prop.sv
prep -top sbr_tr_interp_prop

[files]
rtl/tr/sbr_tr_nco.v rtl/tr/sbr_tr_nco.v
rtl/tr/sbr_tr_mupow.v rtl/tr/sbr_tr_mupow.v
rtl/include/sbr_defs.vh rtl/include/sbr_defs.vh
dv/formal/sbr_tr_interp_prop.sv dv/formal/sbr_tr_interp_prop.sv
