+incdir+rtl
rtl/anm_ram_1r1w.v
rtl/anm_fifo.v
rtl/anm_angle_twiddle.v
rtl/anm_angle_fft_delay.v
rtl/anm_angle_fft_stage.v
rtl/anm_angle_fft_reorder.v
rtl/anm_angle_fft.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
rtl/checkers/anm_handshake_chk.sv
rtl/checkers/anm_angle_fft_chk.sv
dv/units/angle_fft/tb_anm_angle_fft.sv
