# Doppler sort and rank select of one look against brute-force references.
# rank: n, k' and the k'-th smallest by counting, with the sort feeding the
# select, at seven slots (Tr up to 2 with Gr up to 1), four Doppler words
# (Td up to 2) and 3-bit words. sum: the sum of the k' smallest at five
# slots and 2-bit words. network: the full 16-key sorting network of five
# stages on one-bit keys, which by the 0-1 principle covers every key width.
# compare: one compare-and-swap at the full 33-bit key.
# All four are k-induction proofs of depth 10, so unbounded, as every
# register is set by the last eight cycles of input. reach: covers the top
# split, a full window taken whole and the range words running out.

[tasks]
rank
sum
network
compare
reach

[options]
rank: mode prove
sum: mode prove
network: mode prove
compare: mode prove
reach: mode cover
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
