# Equivalent because the unread training tap is zero for tap age 0 or all ones

[gold]
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v GOLD
prep -top anm_winsum_look
# Flattened, so the tied tap age is a constant inside the segment. The tap
# output is kept, so its logic is compared with the tie-off folded in
# although nothing reads it.
flatten
setattr -set keep 1 w:u_train.tap_next

[gate]
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v GATE
prep -top anm_winsum_look
flatten
setattr -set keep 1 w:u_train.tap_next

# Neither tap age names one of the 32 cells. The fault changes the tap age
# itself, so it is left unmatched.
[match anm_winsum_look]
gold-nomatch u_train.tap_age
gate-nomatch u_train.tap_age

[strategy sat]
use sat
depth 2
