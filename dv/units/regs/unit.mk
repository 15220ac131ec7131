# Register file unit test

UNIT_TESTS += test-regs

.PHONY: test-regs
test-regs:
	$(call sim_run,dv/units/regs/regs.f,tb_anm_regs,1,)
