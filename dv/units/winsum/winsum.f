+incdir+rtl
rtl/anm_ram_1r1w.v
rtl/anm_winsum_delay.v
rtl/anm_winsum_look.v
rtl/anm_winsum_arm.v
rtl/anm_winsum.v
rtl/checkers/anm_winsum_chk.sv
dv/units/winsum/tb_anm_winsum.sv
