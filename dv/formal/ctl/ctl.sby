# Job end bounds of the sequencer at MAX_RANGE 4 and MAX_DOPPLER 3, any
# 32-bit watchdog budget and a peer drain of 4 cycles. The prove task is
# unbounded (k-induction of depth 4). The reach tasks expect their goal to
# fail within 160 cycles: a frame that completes, and a timeout after the
# first read command, both past the 131-cycle table copy.

[tasks]
prove
reach_done
reach_timeout

[options]
prove: mode prove
prove: depth 4
reach_done: mode bmc
reach_done: depth 160
reach_done: expect fail
reach_timeout: mode bmc
reach_timeout: depth 160
reach_timeout: expect fail

[engines]
prove: smtbmc yices
reach_done: abc bmc3
reach_timeout: abc bmc3

[script]
prove: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=0 -G REACH=0
reach_done: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=1 -G REACH=1
reach_timeout: read_slang -I rtl rtl/anm_ctl.v anm_ctl_formal.sv --top anm_ctl_formal -G PROGRESS=0 -G REACH=2
prep -top anm_ctl_formal

[files]
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_ctl.v rtl/anm_ctl.v
anm_ctl_formal.sv dv/formal/ctl/anm_ctl_formal.sv
