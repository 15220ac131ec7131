# Window sum unit test, in the simulator from reset and under Verilator from a random start state

UNIT_TESTS += test-winsum test-winsum-verilator
VLT_UNITS += winsum

.PHONY: test-winsum
test-winsum:
	$(call sim_run,dv/units/winsum/winsum.f,tb_anm_winsum,1,)
