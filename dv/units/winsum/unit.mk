# Window sum unit test

UNIT_TESTS += test-winsum
FULL_UNIT_TESTS += test-winsum-verilator
VLT_UNITS += winsum

.PHONY: test-winsum
test-winsum:
	$(call sim_run,dv/units/winsum/winsum.f,tb_anm_winsum,1,)
	$(call sim_run_random,dv/units/winsum/winsum.f,tb_anm_winsum,2,,anm_winsum)
