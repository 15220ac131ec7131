+incdir+rtl
-f dv/models/models.f
rtl/anm_ram_sp.v
rtl/anm_ram_1r1w.v
rtl/anm_fifo.v
rtl/anm_axi_split.v
rtl/anm_axi_rd_buf.v
rtl/anm_axi_rd.v
rtl/checkers/anm_handshake_chk.sv
rtl/checkers/anm_axi_rd_chk.sv
dv/units/axi_rd/tb_anm_axi_rd.sv
