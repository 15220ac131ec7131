+incdir+rtl
rtl/anm_ram_1r1w.v
rtl/anm_angle_quarter.v
rtl/anm_angle_cal_phasor.v
rtl/anm_angle_cal_channel.v
rtl/anm_angle_cal_grid.v
rtl/anm_angle_cal.v
