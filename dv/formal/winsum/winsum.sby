# Window sums of one look at small sizes

[tasks]
prove
reach

[options]
prove: mode prove
reach: mode bmc
reach: depth 30
# The reach task passes when its goal shows up as a failed assertion within
# 30 cycles
reach: expect fail
timeout 600

[engines]
prove: abc pdr
reach: abc bmc3

[script]
prove: read_slang -I . --top anm_winsum_formal anm_winsum_delay.v anm_winsum_look.v anm_winsum_formal.sv -G REACH=0
reach: read_slang -I . --top anm_winsum_formal anm_winsum_delay.v anm_winsum_look.v anm_winsum_formal.sv -G REACH=1
prep -top anm_winsum_formal

[files]
rtl/anm_defs.vh
rtl/anm_winsum_delay.v
rtl/anm_winsum_look.v
dv/formal/winsum/anm_winsum_formal.sv
