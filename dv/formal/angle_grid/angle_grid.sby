# Grid buffer ownership of the calibration unit

[tasks]
prove
reach_reuse reach
reach_overlap reach
reach_restart reach

[options]
prove: mode prove
prove: depth 2
reach: mode bmc
reach: expect fail
reach_reuse: depth 650
reach_overlap: depth 260
reach_restart: depth 500
# The goals fall in steps 633, 248 and 496
reach: vcd_sim on
timeout 300

[engines]
prove: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang -I rtl anm_ram_1r1w_empty.v rtl/anm_angle_quarter.v rtl/anm_angle_cal_phasor.v rtl/anm_angle_cal_channel.v rtl/anm_angle_cal_grid.v rtl/anm_angle_cal.v anm_angle_cal_formal.sv --top anm_angle_cal_formal -G REACH=0
reach_reuse: read_slang -I rtl anm_ram_1r1w_empty.v rtl/anm_angle_quarter.v rtl/anm_angle_cal_phasor.v rtl/anm_angle_cal_channel.v rtl/anm_angle_cal_grid.v rtl/anm_angle_cal.v anm_angle_cal_formal.sv --top anm_angle_cal_formal -G REACH=1
reach_overlap: read_slang -I rtl anm_ram_1r1w_empty.v rtl/anm_angle_quarter.v rtl/anm_angle_cal_phasor.v rtl/anm_angle_cal_channel.v rtl/anm_angle_cal_grid.v rtl/anm_angle_cal.v anm_angle_cal_formal.sv --top anm_angle_cal_formal -G REACH=2
reach_restart: read_slang -I rtl anm_ram_1r1w_empty.v rtl/anm_angle_quarter.v rtl/anm_angle_cal_phasor.v rtl/anm_angle_cal_channel.v rtl/anm_angle_cal_grid.v rtl/anm_angle_cal.v anm_angle_cal_formal.sv --top anm_angle_cal_formal -G REACH=3
prep -top anm_angle_cal_formal

[files]
# The grid RAMs hold no data, since every property concerns writes
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_angle_defs.vh rtl/anm_angle_defs.vh
rtl/anm_angle_quarter.v rtl/anm_angle_quarter.v
rtl/anm_angle_cal_phasor.v rtl/anm_angle_cal_phasor.v
rtl/anm_angle_cal_channel.v rtl/anm_angle_cal_channel.v
rtl/anm_angle_cal_grid.v rtl/anm_angle_cal_grid.v
rtl/anm_angle_cal.v rtl/anm_angle_cal.v
anm_ram_1r1w_empty.v dv/formal/angle_grid/anm_ram_1r1w_empty.v
anm_angle_cal_formal.sv dv/formal/angle_grid/anm_angle_cal_formal.sv
