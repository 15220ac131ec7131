rtl/checkers/anm_handshake_chk.sv
rtl/checkers/anm_regs_chk.sv
rtl/checkers/anm_ctl_chk.sv
rtl/checkers/anm_axi_rd_chk.sv
rtl/checkers/anm_axi_wr_chk.sv
rtl/checkers/anm_integ_chk.sv
rtl/checkers/anm_rowbuf_chk.sv
rtl/checkers/anm_winsum_chk.sv
rtl/checkers/anm_os_chk.sv
rtl/checkers/anm_decide_chk.sv
rtl/checkers/anm_peak_chk.sv
rtl/checkers/anm_gather_chk.sv
rtl/checkers/anm_dres_store_chk.sv
rtl/checkers/anm_dres_chk.sv
rtl/checkers/anm_apb_chk.sv
rtl/checkers/anm_axi_chk.sv
rtl/checkers/anm_cfar_chk.sv
rtl/checkers/anm_ctl_bound_chk.sv
rtl/checkers/anm_cmap_chk.sv
rtl/checkers/anm_intf_chk.sv
rtl/checkers/anm_cover_chk.sv
rtl/checkers/anm_blank_cover_chk.sv
