# Peak unit test against the model's records

UNIT_TESTS += test-angle_peak
FULL_UNIT_TESTS += test-angle_peak-verilator
VLT_UNITS += angle_peak

PEAK_VECTORS := $(BUILD_DIR)/angle_peak/vectors.txt

# Written under a temporary name first, because make test-full runs both
# targets below at once
$(PEAK_VECTORS): dv/units/angle_peak/gen_peak_vectors.py $(wildcard dv/model/*.py)
	@mkdir -p $(@D)
	$(PYTHON) dv/units/angle_peak/gen_peak_vectors.py $@.$$$$ && mv $@.$$$$ $@

.PHONY: test-angle_peak
test-angle_peak: $(PEAK_VECTORS)
	$(call sim_run,dv/units/angle_peak/angle_peak.f,tb_anm_angle_peak,1,+vectors=$(PEAK_VECTORS))
	$(call sim_run_random,dv/units/angle_peak/angle_peak.f,tb_anm_angle_peak,2,+vectors=$(PEAK_VECTORS),anm_angle_peak)

# The Verilator run takes the same vectors. Its folder is spelled out because
# verilator.mk, which names it, is read after this file.
PEAK_VLT_RESULT := $(BUILD_DIR)/units-verilator/runs/angle_peak/result
$(PEAK_VLT_RESULT): $(PEAK_VECTORS)
$(PEAK_VLT_RESULT): VLT_RUN_FLAGS += +vectors=$(PEAK_VECTORS)
