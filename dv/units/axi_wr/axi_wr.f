+incdir+rtl
-f dv/models/models.f
rtl/anm_ram_1r1w.v
rtl/anm_fifo.v
rtl/anm_axi_split.v
rtl/anm_map_pack.v
rtl/anm_axi_wr.v
rtl/checkers/anm_handshake_chk.sv
rtl/checkers/anm_axi_wr_chk.sv
dv/units/axi_wr/tb_anm_axi_wr.sv
