# The training segment's tap is not read, and neither a tap age of 0 nor one
# of all ones names an entry of its 32 cells, so the tap output is zero either
# way. The design is flattened, so the tied tap age is a constant inside the
# segment. The tap age itself is left unmatched, because the fault changes it,
# and the tap output is kept, so its logic is compared with the tie-off folded
# in although nothing reads it.

[gold]
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v GOLD
prep -top anm_winsum_look
flatten
setattr -set keep 1 w:u_train.tap_next

[gate]
read_verilog -sv -IROOT/rtl ROOT/rtl/anm_winsum_delay.v GATE
prep -top anm_winsum_look
flatten
setattr -set keep 1 w:u_train.tap_next

[match anm_winsum_look]
gold-nomatch u_train.tap_age
gate-nomatch u_train.tap_age

[strategy sat]
use sat
depth 2
