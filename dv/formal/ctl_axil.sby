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
read_slang -I rtl/include --top sbr_ctl_axil_prop rtl/ctl/sbr_ctl_axil.v dv/formal/sbr_ctl_axil_prop.sv
prep -top sbr_ctl_axil_prop

[files]
rtl/ctl/sbr_ctl_axil.v rtl/ctl/sbr_ctl_axil.v
rtl/include/sbr_defs.vh rtl/include/sbr_defs.vh
dv/formal/sbr_ctl_axil_prop.sv dv/formal/sbr_ctl_axil_prop.sv
