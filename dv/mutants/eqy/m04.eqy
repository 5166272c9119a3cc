[gold]
read_verilog -sv -Igold/rtl/include -Igold/rtl/common gold/rtl/ctl/sbr_ctl_seq.v
prep -top sbr_ctl_seq

[gate]
read_verilog -sv -Igate/rtl/include -Igate/rtl/common gate/rtl/ctl/sbr_ctl_seq.v
prep -top sbr_ctl_seq

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
