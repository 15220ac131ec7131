# When K equals N the step is N either way, so the k' table does not change

[gold]
read_verilog -sv -IROOT/rtl GOLD
prep -top anm_ctl

[gate]
read_verilog -sv -IROOT/rtl GATE
prep -top anm_ctl

[strategy sby]
use sby
depth 2
engine smtbmc yices
