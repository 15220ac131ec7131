# Doppler sort and rank select proofs

[tasks]
rank
sum
network
compare
reach

[options]
rank: mode prove
sum: mode prove
# One-bit keys are enough for the network, because of the 0-1 principle, and
# compare covers the full key width
network: mode prove
compare: mode prove
reach: mode cover
# Every register is set by the last eight cycles of input, so induction at
# depth 10 is unbounded
depth 10
reach: depth 14
timeout 600

[engines]
smtbmc bitwuzla

[script]
rank: read_slang -I rtl rtl/anm_os_pair_sum.v rtl/anm_os_sort.v rtl/anm_os_split.v rtl/anm_os_select.v anm_os_select_formal.sv --top anm_os_select_formal -G CHECK=1
sum: read_slang -I rtl rtl/anm_os_pair_sum.v rtl/anm_os_sort.v rtl/anm_os_split.v rtl/anm_os_select.v anm_os_select_formal.sv --top anm_os_select_formal -G CHECK=2 -G DATA_W=2 -G SLOTS=5 -G SUM_W=6
reach: read_slang -I rtl rtl/anm_os_pair_sum.v rtl/anm_os_sort.v rtl/anm_os_split.v rtl/anm_os_select.v anm_os_select_formal.sv --top anm_os_select_formal
network: read_slang -I rtl rtl/anm_os_sort.v anm_os_sort_formal.sv --top anm_os_sort_formal -G COUNT=16 -G KEY_W=1 -G STAGES=5
compare: read_slang -I rtl rtl/anm_os_sort.v anm_os_sort_formal.sv --top anm_os_sort_formal -G COUNT=2 -G KEY_W=33 -G STAGES=1
rank: prep -top anm_os_select_formal
sum: prep -top anm_os_select_formal
reach: prep -top anm_os_select_formal
network: prep -top anm_os_sort_formal
compare: prep -top anm_os_sort_formal

[files]
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_os_pair_sum.v rtl/anm_os_pair_sum.v
rtl/anm_os_sort.v rtl/anm_os_sort.v
rtl/anm_os_split.v rtl/anm_os_split.v
rtl/anm_os_select.v rtl/anm_os_select.v
anm_os_select_formal.sv dv/formal/os/anm_os_select_formal.sv
anm_os_sort_formal.sv dv/formal/os/anm_os_sort_formal.sv
