# Sorted window unit test, in the simulator from reset and from a random start
# state, and in make test-full also under Verilator from a random start state

UNIT_TESTS += test-os
FULL_UNIT_TESTS += test-os-verilator
VLT_UNITS += os

.PHONY: test-os
test-os:
	$(call sim_run,dv/units/os/os.f,tb_anm_os,1,)
	$(call sim_run_random,dv/units/os/os.f,tb_anm_os,2,,anm_os)
