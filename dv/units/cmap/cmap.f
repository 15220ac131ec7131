+incdir+rtl
rtl/anm_ram_1r1w.v
rtl/anm_fifo.v
rtl/anm_cmap_mulcmp.v
rtl/anm_cmap_fetch.v
rtl/anm_cmap_update.v
rtl/anm_cmap_write.v
rtl/anm_cmap.v
dv/models/fakeregfile_64x64.v
dv/models/fakeregfile_128x64.v
rtl/checkers/anm_handshake_chk.sv
rtl/checkers/anm_cmap_chk.sv
dv/units/cmap/tb_anm_cmap.sv
