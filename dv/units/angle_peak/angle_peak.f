+incdir+rtl
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
rtl/anm_ram_1r1w.v
rtl/anm_fifo.v
rtl/anm_interp.v
rtl/anm_log2_table.v
rtl/anm_log2.v
rtl/anm_angle_peak_power.v
rtl/anm_angle_peak_search.v
rtl/anm_angle_peak_finish.v
rtl/anm_angle_peak.v
rtl/checkers/anm_handshake_chk.sv
rtl/checkers/anm_angle_peak_chk.sv
dv/units/angle_peak/tb_anm_angle_peak.sv
