# Sorted window proof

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
