# Interference detector unit test

UNIT_TESTS += test-intf
FULL_UNIT_TESTS += test-intf-verilator
VLT_UNITS += intf

.PHONY: test-intf
test-intf:
	$(call sim_run,dv/units/intf/intf.f,tb_anm_intf,1,)
	$(call sim_run_random,dv/units/intf/intf.f,tb_anm_intf,2,,anm_intf)
