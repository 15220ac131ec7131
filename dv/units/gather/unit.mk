# Gather unit test: cap, overflow, ordering, late acknowledges and held requests

UNIT_TESTS += test-gather

.PHONY: test-gather
test-gather:
	$(call sim_run,dv/units/gather/gather.f,tb_anm_gather,1,)
