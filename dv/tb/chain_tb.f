+incdir+dv/tb
+define+TB_MAX_RANGE=64
+define+TB_MAX_DOPPLER=16
-f rtl/anm_cfar.f
rtl/anm_angle_regs_bank.v
rtl/anm_angle_regs.v
rtl/anm_angle_ctl.v
rtl/anm_angle_quarter.v
rtl/anm_angle_cal_phasor.v
rtl/anm_angle_cal_channel.v
rtl/anm_angle_cal_grid.v
rtl/anm_angle_cal.v
rtl/anm_angle_twiddle.v
rtl/anm_angle_fft_delay.v
rtl/anm_angle_fft_stage.v
rtl/anm_angle_fft_reorder.v
rtl/anm_angle_fft.v
rtl/anm_angle_peak_power.v
rtl/anm_angle_peak_search.v
rtl/anm_angle_peak_finish.v
rtl/anm_angle_peak.v
rtl/anm_angle.v
-f dv/models/models.f
-f rtl/checkers.f
rtl/checkers/anm_angle_regs_chk.sv
rtl/checkers/anm_angle_ctl_chk.sv
rtl/checkers/anm_angle_cal_chk.sv
rtl/checkers/anm_angle_fft_chk.sv
rtl/checkers/anm_angle_peak_chk.sv
rtl/checkers/anm_angle_chk.sv
dv/tb/anm_tb_pkg.sv
dv/tb/anm_apb_driver.sv
dv/tb/anm_axi_mem.sv
dv/tb/tb_anm_chain.sv
