# Interference detector unit test: every mode, thresholds, bursts, a held
# mask sink and unwinds in each phase, in the simulator from reset and from a
# random start state, and in make test-full also under Verilator from a random
# start state

UNIT_TESTS += test-intf
FULL_UNIT_TESTS += test-intf-verilator
VLT_UNITS += intf

.PHONY: test-intf
test-intf:
	$(call sim_run,dv/units/intf/intf.f,tb_anm_intf,1,)
	$(call sim_run_random,dv/units/intf/intf.f,tb_anm_intf,2,,anm_intf)
