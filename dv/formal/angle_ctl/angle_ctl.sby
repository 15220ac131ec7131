# Job-end bounds of the angle sequencer with free queue heads (record count
# 0 to 3 or above the limit, any looks, mask, grid, compensation fields and
# base alignment), any 32-bit watchdog budget, free channel entries, aborts at
# any time and bus errors once a read has been accepted (read) or a record
# sent to peak (write). Record beats come in order, one per accepted read,
# and stay offered until taken. A record is acknowledged only after it has
# retired and its last snapshot read has been accepted, in order. From the
# DRAIN-th cycle of unwind on (DRAIN = 8 = max(R, W, 8)) every unit is idle.
# prove: a config failure ends the job in cycle T_chk + 3 = 195 with the
# failing checks and no read command or descriptor, the entries are read in
# cycles 1 to 192, an abort, bus error or watchdog expiry ends the job within
# DRAIN + 3 cycles of reaching the sequencer (one cycle after the ABORT write
# or the R or B response, so by t + DRAIN + 4), the watchdog expires in cycle
# B + 1 and a TIMEOUT job ends by B + DRAIN + 4, no read command or descriptor
# is offered while unwinding, one job_end per job_start with a code that
# matches its cause. k-induction of depth 4, unbounded.
# bound_done: the same with the normal path's response times added: read
# commands and descriptors wait at most 1 cycle, the oldest owed record beat
# comes within R = 2 cycles of the later of its read's acceptance and the
# previous beat's take, the oldest ready record is acknowledged within
# n (R + T_look) + T_rec + W cycles of the later of its readiness and the
# previous acknowledge (n the looks in MASK, T_look = 3, T_rec = 3, W = 2),
# and the units are idle 2 cycles after the last acknowledge. A job of up to
# 3 records that nothing stops then ends DONE by T_chk + 3 + J ((n + 5) R +
# n T_look + T_rec + W + 32), the bound of the specification at these
# latencies. k-induction of depth 4, unbounded.
# The reach tasks answer every request at once and expect their goal to fail
# within the stated depth: a DONE job of three records of two looks, a CONFIG end
# from a channel position, and ABORTED, BUS and TIMEOUT ends each after the
# first read command (steps 213, 196, 201, 202 and 205).

[tasks]
prove induct
bound_done induct
reach_done reach
reach_config reach
reach_abort reach
reach_bus reach
reach_timeout reach

[options]
induct: mode prove
induct: depth 4
reach: mode bmc
reach: expect fail
reach: vcd_sim on
reach_done: depth 230
reach_config: depth 210
reach_abort: depth 220
reach_bus: depth 220
reach_timeout: depth 220
timeout 300

[engines]
induct: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang -I rtl rtl/anm_angle_ctl.v anm_angle_ctl_formal.sv --top anm_angle_ctl_formal -G PROGRESS=0 -G REACH=0
bound_done: read_slang -I rtl rtl/anm_angle_ctl.v anm_angle_ctl_formal.sv --top anm_angle_ctl_formal -G PROGRESS=1 -G REACH=0
reach_done: read_slang -I rtl rtl/anm_angle_ctl.v anm_angle_ctl_formal.sv --top anm_angle_ctl_formal -G PROGRESS=1 -G REACH=1
reach_config: read_slang -I rtl rtl/anm_angle_ctl.v anm_angle_ctl_formal.sv --top anm_angle_ctl_formal -G PROGRESS=1 -G REACH=2
reach_abort: read_slang -I rtl rtl/anm_angle_ctl.v anm_angle_ctl_formal.sv --top anm_angle_ctl_formal -G PROGRESS=1 -G REACH=3
reach_bus: read_slang -I rtl rtl/anm_angle_ctl.v anm_angle_ctl_formal.sv --top anm_angle_ctl_formal -G PROGRESS=1 -G REACH=4
reach_timeout: read_slang -I rtl rtl/anm_angle_ctl.v anm_angle_ctl_formal.sv --top anm_angle_ctl_formal -G PROGRESS=1 -G REACH=5
prep -top anm_angle_ctl_formal

[files]
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_angle_defs.vh rtl/anm_angle_defs.vh
rtl/anm_angle_ctl.v rtl/anm_angle_ctl.v
anm_angle_ctl_formal.sv dv/formal/angle_ctl/anm_angle_ctl_formal.sv
