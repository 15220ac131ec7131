# The blank delay line's tap output is not read, so its tap age reaches no
# output. Only anm_winsum.v differs between the two sides, so the look engines
# are read as black boxes on both.

[gold]
read_verilog -sv -IROOT/rtl -lib ROOT/rtl/anm_winsum_arm.v ROOT/rtl/anm_winsum_look.v
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v GOLD
prep -top anm_winsum

[gate]
read_verilog -sv -IROOT/rtl -lib ROOT/rtl/anm_winsum_arm.v ROOT/rtl/anm_winsum_look.v
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v GATE
prep -top anm_winsum

[strategy sby]
use sby
depth 2
engine smtbmc yices
