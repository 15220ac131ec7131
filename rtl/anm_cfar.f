+incdir+rtl
rtl/anm_ram_sp.v
rtl/anm_ram_1r1w.v
rtl/anm_fifo.v
rtl/anm_cfar.v
