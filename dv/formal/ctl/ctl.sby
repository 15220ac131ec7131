# Job end bounds of the sequencer at MAX_RANGE 4 and MAX_DOPPLER 3, with the
# table copy cut to a 32-entry row and a 64-entry pooled region, any 32-bit
# watchdog budget, a drain of 4 cycles, and read commands taken within 2
# cycles, map row acks within 4, the column tests of a blanking job done
# within L*R+16 cycles of the last pass-1 map row ack and the frame drained
# within 4 on the normal path. Jobs run with blanking off, Absolute or Cross.
# prove: the watchdog, abort, bus error and config error bounds (the
# clutter mode, shift, base, OS rank and blanking checks among them), the
# run state rules, the pass-2 read-back gate and the k' table entries,
# k-induction of depth 4. prove_size: the same properties at MAX_RANGE 65
# and MAX_DOPPLER 17, where Tr and Td reach 32 and 8, so the k' table runs
# with N up to 80. bound_done: the DONE bound over one or two passes,
# k-induction of depth 3. All three are unbounded. The reach tasks expect
# their goal to fail within 120 cycles: a completed frame, a config error, a
# timeout, an abort and a bus error each after the first read command, a
# config error that reports the clutter shift and base checks together, a
# completed OS2D or CMLD2D frame with a rank above 2*Tr, a completed
# blanking frame, a blanking job stopped between its passes, a completed
# stagger frame and a stagger job that fails the fold check. In stagger jobs
# the fold check of dres ends exactly 16 cycles after job_clear with a free
# verdict, and dres idle is one of the idle inputs.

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
induct: mode prove
induct: depth 4
bound_done: mode prove
bound_done: depth 3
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
