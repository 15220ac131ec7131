# Gather unit test: cap, overflow, ordering, late acknowledges and held
# requests, in the simulator from reset and under Verilator from a random start state

UNIT_TESTS += test-gather test-gather-verilator
VLT_UNITS += gather

.PHONY: test-gather
test-gather:
	$(call sim_run,dv/units/gather/gather.f,tb_anm_gather,1,)
