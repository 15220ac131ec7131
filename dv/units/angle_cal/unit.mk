# Calibration unit test against the model's grids

CAL_VECTORS := $(BUILD_DIR)/angle_cal/vectors.txt
CAL_RTL_F := dv/units/angle_cal/angle_cal_rtl.f

UNIT_TESTS += test-angle_cal
FULL_UNIT_TESTS += test-angle_cal-verilator
VLT_UNITS += angle_cal

$(CAL_VECTORS): dv/units/angle_cal/gen_cal_vectors.py dv/model/anm_angle_model.py
	$(PYTHON) dv/units/angle_cal/gen_cal_vectors.py $@

.PHONY: test-angle_cal lint-angle_cal elab-angle_cal
test-angle_cal: $(CAL_VECTORS)
	$(call sim_run,dv/units/angle_cal/angle_cal.f,tb_anm_angle_cal,1,+vectors=$(CAL_VECTORS))
	$(call sim_run_random,dv/units/angle_cal/angle_cal.f,tb_anm_angle_cal,2,+vectors=$(CAL_VECTORS),anm_angle_cal)

# The Verilator run reads the same vectors
$(BUILD_DIR)/units-verilator/runs/angle_cal/result: $(CAL_VECTORS)
$(BUILD_DIR)/units-verilator/runs/angle_cal/result: VLT_RUN_FLAGS += +vectors=$(CAL_VECTORS)

# Lint and synthesis read of the unit alone
lint-angle_cal:
	verilator --lint-only -Wall -f $(CAL_RTL_F) $(MACRO_MODELS) --top-module anm_angle_cal
	verilator --lint-only -Wall -Wno-UNUSEDSIGNAL -f $(CAL_RTL_F) rtl/checkers/anm_angle_cal_chk.sv \
	  $(MACRO_MODELS) --top-module anm_angle_cal
	slang -q -f $(CAL_RTL_F) rtl/checkers/anm_angle_cal_chk.sv $(MACRO_MODELS) --top anm_angle_cal

elab-angle_cal:
	$(call elab_run,anm_angle_cal,$(CAL_RTL_F),$(MACRO_MODELS))
