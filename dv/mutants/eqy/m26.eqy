# submodules are read as black boxes on both sides; the mutated line is in sbr_eqa itself
[gold]
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/common/sbr_ram_1r1w.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eq/sbr_eq_commit.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa_pick.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa_window.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa_cma.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa_grad.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa_taps.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa_stat.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa_sing.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa_shift.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa_level.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa_peak.v
read_verilog -sv -lib -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa_kick.v
read_verilog -sv -Igold/rtl/include -Igold/rtl/common gold/rtl/eqa/sbr_eqa.v
chparam -set P 8 -set NTAPS 15 sbr_eqa
prep -top sbr_eqa

[gate]
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/common/sbr_ram_1r1w.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eq/sbr_eq_commit.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa_pick.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa_window.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa_cma.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa_grad.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa_taps.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa_stat.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa_sing.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa_shift.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa_level.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa_peak.v
read_verilog -sv -lib -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa_kick.v
read_verilog -sv -Igate/rtl/include -Igate/rtl/common gate/rtl/eqa/sbr_eqa.v
chparam -set P 8 -set NTAPS 15 sbr_eqa
prep -top sbr_eqa

[strategy sat]
use sat
depth 4
