# Job-end bounds of the angle sequencer

[tasks]
# prove keeps the drain rule only, bound_done adds the normal path's times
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
# The goals fall in steps 213, 196, 201, 202 and 205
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
