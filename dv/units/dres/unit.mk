# Resolve unit test: list order, match tables, fold hypotheses against their
# formulas, overflows, room and unwinding, in the simulator from reset and
# from a random start state, and in make test-full also under Verilator

UNIT_TESTS += test-dres
FULL_UNIT_TESTS += test-dres-verilator
VLT_UNITS += dres

.PHONY: test-dres
test-dres:
	$(call sim_run,dv/units/dres/dres.f,tb_anm_dres,1,)
	$(call sim_run_random,dv/units/dres/dres.f,tb_anm_dres,2,,anm_dres)
