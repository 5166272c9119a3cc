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
read_slang -I rtl/include --top sbr_ctl_commit_prop rtl/ctl/sbr_ctl_commit.v dv/formal/sbr_ctl_commit_prop.sv
prep -top sbr_ctl_commit_prop

[files]
rtl/ctl/sbr_ctl_commit.v rtl/ctl/sbr_ctl_commit.v
rtl/include/sbr_defs.vh rtl/include/sbr_defs.vh
rtl/include/sbr_params.vh rtl/include/sbr_params.vh
dv/formal/sbr_ctl_commit_prop.sv dv/formal/sbr_ctl_commit_prop.sv
