+incdir+rtl
-f dv/models/models.f
rtl/anm_ram_sp.v
rtl/anm_fifo.v
rtl/anm_cmap_mulcmp.v
rtl/anm_intf_test.v
rtl/anm_intf.v
rtl/checkers/anm_handshake_chk.sv
rtl/checkers/anm_intf_chk.sv
dv/units/intf/tb_anm_intf.sv
