# Equivalent because the unread blank tap is zero for tap age 0 or all ones

[gold]
# Only anm_winsum.v differs, so the look engines and arm trees are black boxes
read_verilog -sv -IROOT/rtl -lib ROOT/rtl/anm_winsum_arm.v ROOT/rtl/anm_winsum_look.v
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v ROOT/rtl/anm_ram_1r1w.v GOLD
prep -top anm_winsum
# Flattened, so the tied ports of the delay line and of the raw delay RAM
# are constants inside them. The tap output is kept, so its logic is
# compared with the tie-off folded in although nothing reads it.
flatten
setattr -set keep 1 w:u_blank_front.tap_next

[gate]
read_verilog -sv -IROOT/rtl -lib ROOT/rtl/anm_winsum_arm.v ROOT/rtl/anm_winsum_look.v
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v ROOT/rtl/anm_ram_1r1w.v GATE
prep -top anm_winsum
flatten
setattr -set keep 1 w:u_blank_front.tap_next

# Neither tap age names one of the 35 cells. The fault changes the tap age
# itself, so it is left unmatched.
[match anm_winsum]
gold-nomatch u_blank_front.tap_age
gate-nomatch u_blank_front.tap_age

[strategy sat]
use sat
depth 2
