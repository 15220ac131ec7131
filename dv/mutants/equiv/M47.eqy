# When K equals N the step is N either way, so kp_step_reg loads the same
# value. The controller has no instances, so the whole module is compared and
# nothing is left unmatched.

[gold]
read_verilog -sv -IROOT/rtl GOLD
prep -top anm_ctl

[gate]
read_verilog -sv -IROOT/rtl GATE
prep -top anm_ctl

[strategy sat]
use sat
depth 2
