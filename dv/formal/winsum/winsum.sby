# Running sums of one look at Tr <= 2, Gr <= 1, R <= 8 and 2-bit cells, with a
# blank flag per column.
# prove: abc pdr, unbounded. reach: expects its goal to fail within 30
# cycles, a step of a row of 8 cells at Tr = 2 and Gr = 1 with the lagging arm
# full, a censored cell, a blanked cell in the leading arm and a blanked CUT.

[tasks]
prove
reach

[options]
prove: mode prove
reach: mode bmc
reach: depth 30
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
