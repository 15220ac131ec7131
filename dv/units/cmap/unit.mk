# Clutter map unit test

UNIT_TESTS += test-cmap
FULL_UNIT_TESTS += test-cmap-verilator
VLT_UNITS += cmap

.PHONY: test-cmap
test-cmap:
	$(call sim_run,dv/units/cmap/cmap.f,tb_anm_cmap,1,)
	$(call sim_run_random,dv/units/cmap/cmap.f,tb_anm_cmap,2,,anm_cmap)
