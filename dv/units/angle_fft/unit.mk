# FFT unit test against the model's transforms

UNIT_TESTS += test-angle_fft
FULL_UNIT_TESTS += test-angle_fft-verilator
VLT_UNITS += angle_fft

ANGLE_FFT_VECTORS := $(BUILD_DIR)/angle_fft/vectors
ANGLE_FFT_JOBS := $(ANGLE_FFT_VECTORS)/jobs.txt
ANGLE_FFT_VLT_RESULT := $(BUILD_DIR)/units-verilator/runs/angle_fft/result

$(ANGLE_FFT_JOBS): dv/units/angle_fft/gen_fft_vectors.py dv/model/anm_angle_model.py
	$(PYTHON) dv/units/angle_fft/gen_fft_vectors.py $(ANGLE_FFT_VECTORS)

.PHONY: test-angle_fft
test-angle_fft: $(ANGLE_FFT_JOBS)
	$(call sim_run,dv/units/angle_fft/angle_fft.f,tb_anm_angle_fft,1,+vectors=$(ANGLE_FFT_VECTORS))
	$(call sim_run_random,dv/units/angle_fft/angle_fft.f,tb_anm_angle_fft,2,+vectors=$(ANGLE_FFT_VECTORS),anm_angle_fft)

# The Verilator run reads the same vectors
$(ANGLE_FFT_VLT_RESULT): $(ANGLE_FFT_JOBS)
$(ANGLE_FFT_VLT_RESULT): VLT_RUN_FLAGS += +vectors=$(ANGLE_FFT_VECTORS)
