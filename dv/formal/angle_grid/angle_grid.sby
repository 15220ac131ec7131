# Grid buffer ownership of the calibration unit with free descriptors of one
# to four looks, free snapshot beats and table data, any legal grid (Na 16 to
# 128, Ne 1 to 8) and compensation setting, job_clear at any time and unwind
# at any time, held until the next job_clear. The transform side takes looks
# at will, frees and reads only buffers it owns, and may drop them in unwind
# without a free. The grid RAMs hold no data, since the properties concern
# writes only. prove: nothing is written to a buffer the transform owns,
# writes land only in a buffer being filled, exactly 192 channels reach a
# buffer between its clear and its end, a look is offered only in a buffer
# filled since its release, and the transform's reads never share a RAM port
# with the fill, k-induction of depth 2, unbounded. The reach tasks fix
# Na = 16, Ne = 1 and four looks per descriptor and expect their goal to fail
# within the stated depth: a buffer refilled after its free and offered while
# the transform holds the other (step 631), a grid write while the transform
# reads the other buffer (step 246), and after an unwind that found a buffer
# owned and a look filling, a look of the next job offered (step 492).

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
rtl/anm_defs.vh rtl/anm_defs.vh
rtl/anm_angle_defs.vh rtl/anm_angle_defs.vh
rtl/anm_angle_quarter.v rtl/anm_angle_quarter.v
rtl/anm_angle_cal_phasor.v rtl/anm_angle_cal_phasor.v
rtl/anm_angle_cal_channel.v rtl/anm_angle_cal_channel.v
rtl/anm_angle_cal_grid.v rtl/anm_angle_cal_grid.v
rtl/anm_angle_cal.v rtl/anm_angle_cal.v
anm_ram_1r1w_empty.v dv/formal/angle_grid/anm_ram_1r1w_empty.v
anm_angle_cal_formal.sv dv/formal/angle_grid/anm_angle_cal_formal.sv
