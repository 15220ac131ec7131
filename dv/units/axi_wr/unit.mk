# AXI write master unit testbench

UNIT_TESTS += test-axi_wr
FULL_UNIT_TESTS += test-axi_wr-verilator
VLT_UNITS += axi_wr

.PHONY: test-axi_wr
test-axi_wr:
	$(call sim_run,dv/units/axi_wr/axi_wr.f,tb_anm_axi_wr,1,)
	$(call sim_run_random,dv/units/axi_wr/axi_wr.f,tb_anm_axi_wr,2,,anm_axi_wr)
