# Register file unit test and software header check

UNIT_TESTS += test-angle_regs
FULL_UNIT_TESTS += test-angle_regs-verilator
VLT_UNITS += angle_regs
MODEL_TESTS += header-check-angle

.PHONY: test-angle_regs header-check-angle
test-angle_regs:
	$(call sim_run,dv/units/angle_regs/angle_regs.f,tb_anm_angle_regs,1,)
	$(call sim_run_random,dv/units/angle_regs/angle_regs.f,tb_anm_angle_regs,2,,anm_angle_regs)

# The software header against the interface page and the defines
header-check-angle:
	$(PYTHON) dv/model/check_angle_header.py --work $(BUILD_DIR)/header-angle

# Synthesis read of the unit alone
ANGLE_REGS_RTL := rtl/anm_ram_sp.v rtl/anm_apb_front.v rtl/anm_angle_regs_bank.v rtl/anm_angle_regs.v
ANGLE_REGS_ELAB := $(BUILD_DIR)/elab-angle_regs

.PHONY: elab-angle_regs
elab-angle_regs:
	@mkdir -p $(ANGLE_REGS_ELAB)
	@printf '%s\n' +incdir+rtl $(ANGLE_REGS_RTL) > $(ANGLE_REGS_ELAB)/rtl.f
	$(call elab_run,anm_angle_regs,$(ANGLE_REGS_ELAB)/rtl.f,$(MACRO_MODELS))
