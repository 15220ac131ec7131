# Equivalent because the step is N either way when K equals N

# The controller has no instances, so the whole module is compared and
# nothing is left unmatched
[gold]
read_verilog -sv -IROOT/rtl GOLD
prep -top anm_ctl

[gate]
read_verilog -sv -IROOT/rtl GATE
prep -top anm_ctl

[strategy sat]
use sat
depth 2
