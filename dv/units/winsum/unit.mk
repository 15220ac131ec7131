# Window sum unit test

UNIT_TESTS += test-winsum

.PHONY: test-winsum
test-winsum:
	$(call sim_run,dv/units/winsum/winsum.f,tb_anm_winsum,1,)
