# Register file unit testbench

UNIT_TESTS += test-regs
FULL_UNIT_TESTS += test-regs-verilator
VLT_UNITS += regs

.PHONY: test-regs
test-regs:
	$(call sim_run,dv/units/regs/regs.f,tb_anm_regs,1,)
	$(call sim_run_random,dv/units/regs/regs.f,tb_anm_regs,2,,anm_regs)
