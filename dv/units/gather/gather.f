+incdir+rtl
rtl/anm_ram_1r1w.v
rtl/anm_fifo.v
rtl/anm_gather.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
rtl/checkers/anm_handshake_chk.sv
rtl/checkers/anm_gather_chk.sv
dv/units/gather/tb_anm_gather.sv
