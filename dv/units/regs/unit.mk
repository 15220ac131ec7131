# Register file unit test, in the simulator from reset and under Verilator from a random start state

UNIT_TESTS += test-regs test-regs-verilator
VLT_UNITS += regs

.PHONY: test-regs
test-regs:
	$(call sim_run,dv/units/regs/regs.f,tb_anm_regs,1,)
