# Gather unit test

UNIT_TESTS += test-gather
FULL_UNIT_TESTS += test-gather-verilator
VLT_UNITS += gather

.PHONY: test-gather
test-gather:
	$(call sim_run,dv/units/gather/gather.f,tb_anm_gather,1,)
	$(call sim_run_random,dv/units/gather/gather.f,tb_anm_gather,2,,anm_gather)
