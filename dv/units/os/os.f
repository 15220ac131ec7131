+incdir+rtl
rtl/anm_os_pair_sum.v
rtl/anm_os_arms.v
rtl/anm_os_sort.v
rtl/anm_os_split.v
rtl/anm_os_window.v
rtl/anm_os_select.v
rtl/anm_os.v
rtl/checkers/anm_os_chk.sv
dv/units/os/tb_anm_os.sv
