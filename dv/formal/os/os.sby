# Sorted window at nine slots (Tr up to 3, Gr up to 1) and 3-bit values.
# prove: k-induction of depth 3, an unbounded proof. reach: covers a full
# window taking a step, one holding equal values and a void cell, and one
# taking a step while it holds a blanked cell of the map. The blank flags
# are free per column at each job start.

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 3
reach: mode cover
reach: depth 20
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -I rtl rtl/anm_os_window.v anm_os_formal.sv --top anm_os_formal
prep -top anm_os_formal

[files]
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_os_window.v rtl/anm_os_window.v
anm_os_formal.sv dv/formal/os/anm_os_formal.sv
