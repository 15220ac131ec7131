+incdir+rtl
rtl/anm_ram_sp.v
rtl/anm_ram_1r1w.v
rtl/anm_fifo.v
rtl/anm_dres_fold.v
rtl/anm_dres_store.v
rtl/anm_dres_match.v
rtl/anm_dres.v
dv/models/fakeram7_2048x39.v
dv/models/fakeram7_256x32.v
dv/models/fakeram7_64x256.v
dv/models/fakeram7_256x256.v
dv/models/fakeregfile_128x64.v
dv/models/fakeregfile_64x64.v
rtl/checkers/anm_dres_store_chk.sv
rtl/checkers/anm_dres_chk.sv
dv/units/dres/tb_anm_dres.sv
