# Resolve unit test

UNIT_TESTS += test-dres
FULL_UNIT_TESTS += test-dres-verilator
VLT_UNITS += dres

.PHONY: test-dres
test-dres:
	$(call sim_run,dv/units/dres/dres.f,tb_anm_dres,1,)
	$(call sim_run_random,dv/units/dres/dres.f,tb_anm_dres,2,,anm_dres)
