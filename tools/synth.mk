# Synthesis and layout commands, included by the Makefile after tools.mk

SYNTH ?= gatesyn

SYNTH_DIR := $(BUILD_DIR)/synth
PNR_DIR := $(BUILD_DIR)/pnr
SYNTH_RTL_F ?= rtl/anm_cfar.f
SYNTH_THREADS ?= $(shell nproc)
SYNTH_PERIOD_PS := 3125
SYNTH_UNITS := anm_regs anm_ctl anm_axi_rd anm_axi_wr anm_integ anm_rowbuf \
               anm_winsum anm_os anm_decide anm_peak anm_gather anm_cmap anm_intf anm_dres \
               anm_angle_regs anm_angle_ctl anm_angle_cal anm_angle_fft anm_angle_peak

# The angle block and its units come from their own file list
SYNTH_ANGLE_F := rtl/anm_angle.f
synth_files = $(if $(filter anm_angle%,$(1)),$(SYNTH_ANGLE_F),$(SYNTH_RTL_F))

# Reduced-size top for the gate-level run
SYNTH_SMALL_PARAMS := MAX_RANGE=64 MAX_DOPPLER=16

SYNTH_TARGETS := synth synth-angle synth-unit synth-small synth-units

# Yosys and ABC hang under a long TMPDIR, and the layout flow runs both
$(SYNTH_TARGETS): export TMPDIR := /tmp

# $(call synth_run,TOP,SDC,OUT_DIR,PARAMS)
synth_run = { test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }; } && rm -rf $(3) && mkdir -p $(3) && \
	$(SYNTH) tools/synth.tcl top=$(1) files=$(call synth_files,$(1)) sdc=$(2) out=$(3) \
		threads=$(SYNTH_THREADS) $(addprefix param=,$(4)) 2>&1 | tee $(3)/synth.log && \
	$(PYTHON) tools/synth_report.py --require-met --period $(SYNTH_PERIOD_PS) $(3)

.PHONY: $(SYNTH_TARGETS) synth-report

synth:
	$(call synth_run,anm_cfar,syn/anm_cfar.sdc,$(SYNTH_DIR)/anm_cfar,)

synth-angle:
	$(call synth_run,anm_angle,syn/anm_cfar.sdc,$(SYNTH_DIR)/anm_angle,)

synth-unit:
	@test -n "$(UNIT)" || { echo "give UNIT=anm_name"; exit 1; }
	$(call synth_run,$(UNIT),syn/anm_cfar.sdc,$(SYNTH_DIR)/$(UNIT),)

synth-small:
	$(call synth_run,anm_cfar,syn/anm_cfar.sdc,$(SYNTH_DIR)/anm_cfar_small,$(SYNTH_SMALL_PARAMS))

# Every unit in turn, so that a unit that fails does not stop the others
synth-units:
	@for unit in $(SYNTH_UNITS); do \
		$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-unit UNIT=$$unit > /dev/null 2>&1 || true; \
	done
	$(PYTHON) tools/synth_report.py --require-met --period $(SYNTH_PERIOD_PS) $(addprefix $(SYNTH_DIR)/,$(SYNTH_UNITS))

synth-report:
	$(PYTHON) tools/synth_report.py --require-met --period $(SYNTH_PERIOD_PS) $(sort $(wildcard $(SYNTH_DIR)/anm_*))
