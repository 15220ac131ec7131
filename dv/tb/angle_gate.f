+incdir+rtl
-f dv/models/models.f
dv/tb/anm_tb_pkg.sv
dv/tb/anm_apb_driver.sv
dv/tb/anm_axi_mem.sv
dv/tb/tb_anm_angle.sv
