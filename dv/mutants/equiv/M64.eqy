# The blanking front segment's tap output is not read, so its tap age reaches no output

[gold]
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v ROOT/rtl/anm_winsum_arm.v ROOT/rtl/anm_winsum_look.v GOLD
prep -top anm_winsum

[gate]
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v ROOT/rtl/anm_winsum_arm.v ROOT/rtl/anm_winsum_look.v GATE
prep -top anm_winsum

[strategy sby]
use sby
depth 2
engine smtbmc yices
