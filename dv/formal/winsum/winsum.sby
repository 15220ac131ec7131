# Running sums of one look at Tr <= 2, Gr <= 1, R <= 8 and 2-bit cells
[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 30
prove: mode prove

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
read_slang -I . --top anm_winsum_formal anm_winsum_delay.v anm_winsum_look.v anm_winsum_formal.sv
prep -top anm_winsum_formal

[files]
rtl/anm_defs.vh
rtl/anm_winsum_delay.v
rtl/anm_winsum_look.v
dv/formal/winsum/anm_winsum_formal.sv
