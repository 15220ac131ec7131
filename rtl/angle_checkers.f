rtl/checkers/anm_handshake_chk.sv
rtl/checkers/anm_axi_rd_chk.sv
rtl/checkers/anm_axi_wr_chk.sv
rtl/checkers/anm_angle_regs_chk.sv
rtl/checkers/anm_angle_ctl_chk.sv
rtl/checkers/anm_angle_cal_chk.sv
rtl/checkers/anm_angle_fft_chk.sv
rtl/checkers/anm_angle_peak_chk.sv
rtl/checkers/anm_angle_chk.sv
