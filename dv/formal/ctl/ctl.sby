# Job end proofs of the sequencer at the harness sizes

[tasks]
prove induct
prove_size induct
bound_done
reach_done reach
reach_config reach
reach_timeout reach
reach_abort reach
reach_bus reach
reach_cm_config reach
reach_two_d reach
reach_blank reach
reach_blank_stop reach
reach_stagger reach
reach_alias reach

[options]
# Unbounded, with the harness strengthening
induct: mode prove
induct: depth 4
bound_done: mode prove
bound_done: depth 3
# Each reach goal is an assert, so a reach run passes when it fails
reach: mode bmc
reach: depth 120
reach: expect fail
timeout 600

[engines]
induct: smtbmc yices
bound_done: smtbmc bitwuzla
reach: abc bmc3

[script]
prove: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=0 -G REACH=0
prove_size: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=0 -G REACH=0 -G MAX_RANGE=65 -G MAX_DOPPLER=17
bound_done: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=1 -G REACH=0
reach_done: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=1 -G REACH=1
reach_timeout: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=0 -G REACH=2
reach_config: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=0 -G REACH=3
reach_abort: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=0 -G REACH=4
reach_bus: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=0 -G REACH=5
reach_cm_config: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=0 -G REACH=6
reach_two_d: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=1 -G REACH=7
reach_blank: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=1 -G REACH=8
reach_blank_stop: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=0 -G REACH=9
reach_stagger: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=1 -G REACH=10
reach_alias: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=0 -G REACH=11
prep -top anm_ctl_formal

[files]
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_ctl.v rtl/anm_ctl.v
anm_ctl_formal.sv dv/formal/ctl/anm_ctl_formal.sv
