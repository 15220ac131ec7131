# The blank delay line's tap is not read, and neither a tap age of 0 nor one
# of all ones names an entry of its 35 cells, so the tap output is zero either
# way. Only anm_winsum.v differs between the two sides, so the look engines
# and arm trees are read as black boxes on both. The design is flattened, so
# the tied ports of the delay line and of the raw delay RAM are constants
# inside them. The tap age is left unmatched, because the fault changes it,
# and the tap output is kept, so its logic is compared with the tie-off folded
# in although nothing reads it.

[gold]
read_verilog -sv -IROOT/rtl -lib ROOT/rtl/anm_winsum_arm.v ROOT/rtl/anm_winsum_look.v
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v ROOT/rtl/anm_ram_1r1w.v GOLD
prep -top anm_winsum
flatten
setattr -set keep 1 w:u_blank_front.tap_next

[gate]
read_verilog -sv -IROOT/rtl -lib ROOT/rtl/anm_winsum_arm.v ROOT/rtl/anm_winsum_look.v
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v ROOT/rtl/anm_ram_1r1w.v GATE
prep -top anm_winsum
flatten
setattr -set keep 1 w:u_blank_front.tap_next

[match anm_winsum]
gold-nomatch u_blank_front.tap_age
gate-nomatch u_blank_front.tap_age

[strategy sat]
use sat
depth 2
