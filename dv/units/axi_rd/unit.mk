# AXI read master unit testbench

UNIT_TESTS += test-axi_rd
FULL_UNIT_TESTS += test-axi_rd-verilator
VLT_UNITS += axi_rd

.PHONY: test-axi_rd
test-axi_rd:
	$(call sim_run,dv/units/axi_rd/axi_rd.f,tb_anm_axi_rd,1,)
	$(call sim_run_random,dv/units/axi_rd/axi_rd.f,tb_anm_axi_rd,2,,anm_axi_rd)
