# The training segment's tap output is not read, so its tap age reaches no output

[gold]
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v GOLD
prep -top anm_winsum_look

[gate]
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v GATE
prep -top anm_winsum_look

[strategy sby]
use sby
depth 2
engine smtbmc yices
