+incdir+rtl
-f dv/models/models.f
rtl/checkers/anm_apb_chk.sv
rtl/checkers/anm_axi_chk.sv
dv/tb/anm_tb_pkg.sv
dv/tb/anm_apb_driver.sv
dv/tb/anm_axi_mem.sv
dv/tb/tb_anm_cfar.sv
