# AXI write master unit testbench, in the simulator from reset and from a
# random start state, and in make test-full also under Verilator from a random
# start state

UNIT_TESTS += test-axi_wr
FULL_UNIT_TESTS += test-axi_wr-verilator
VLT_UNITS += axi_wr

.PHONY: test-axi_wr
test-axi_wr:
	$(call sim_run,dv/units/axi_wr/axi_wr.f,tb_anm_axi_wr,1,)
	$(call sim_run_random,dv/units/axi_wr/axi_wr.f,tb_anm_axi_wr,2,,anm_axi_wr)
