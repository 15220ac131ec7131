# Sorted window unit test, once from reset and once from a random start state

UNIT_TESTS += test-os

.PHONY: test-os
test-os:
	$(call sim_run,dv/units/os/os.f,tb_anm_os,1,)
	$(call sim_run_random,dv/units/os/os.f,tb_anm_os,2,,anm_os)
