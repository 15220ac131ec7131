# Synthesis and layout commands, included by the Makefile after tools.mk

SYNTH ?= gatesyn
PNR_EXE ?= $(shell command -v laypnr)

SYNTH_DIR := $(BUILD_DIR)/synth
PNR_DIR := $(BUILD_DIR)/pnr
SYNTH_RTL_F ?= rtl/anm_cfar.f
SYNTH_THREADS ?= $(shell nproc)
SYNTH_PERIOD_PS := 3125
SYNTH_UNITS := anm_regs anm_ctl anm_axi_rd anm_axi_wr anm_integ anm_rowbuf \
               anm_winsum anm_os anm_decide anm_peak anm_gather
PNR_STAGE ?= finish

# Reduced-size top for layout
SYNTH_SMALL_PARAMS := MAX_RANGE=64 MAX_DOPPLER=16

SYNTH_TARGETS := synth synth-unit synth-small synth-units pnr-unit

# Yosys and ABC hang under a long TMPDIR, and the layout flow runs both
$(SYNTH_TARGETS): export TMPDIR := /tmp

# $(call synth_run,TOP,SDC,OUT_DIR,PARAMS)
synth_run = { test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }; } && rm -rf $(3) && mkdir -p $(3) && \
	$(SYNTH) tools/synth.tcl top=$(1) files=$(SYNTH_RTL_F) sdc=$(2) out=$(3) \
		threads=$(SYNTH_THREADS) $(addprefix param=,$(4)) 2>&1 | tee $(3)/synth.log && \
	$(PYTHON) tools/synth_report.py --period $(SYNTH_PERIOD_PS) $(3)

.PHONY: $(SYNTH_TARGETS) synth-report

synth:
	$(call synth_run,anm_cfar,syn/anm_cfar.sdc,$(SYNTH_DIR)/anm_cfar,)

synth-unit:
	@test -n "$(UNIT)" || { echo "give UNIT=anm_name"; exit 1; }
	$(call synth_run,$(UNIT),syn/unit.sdc,$(SYNTH_DIR)/$(UNIT),)

synth-small:
	$(call synth_run,anm_cfar,syn/anm_cfar.sdc,$(SYNTH_DIR)/anm_cfar_small,$(SYNTH_SMALL_PARAMS))

# Every unit in turn, so that a unit that fails does not stop the others
synth-units:
	@for unit in $(SYNTH_UNITS); do \
		$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) synth-unit UNIT=$$unit > /dev/null 2>&1 || true; \
	done
	$(PYTHON) tools/synth_report.py --period $(SYNTH_PERIOD_PS) $(addprefix $(SYNTH_DIR)/,$(SYNTH_UNITS))

synth-report:
	$(PYTHON) tools/synth_report.py --period $(SYNTH_PERIOD_PS) $(sort $(wildcard $(SYNTH_DIR)/anm_*))

# Layout of a synthesized unit, or of the reduced-size top with UNIT=anm_cfar_small
pnr_top = $(patsubst %_small,%,$(UNIT))

pnr-unit:
	@test -n "$(UNIT)" || { echo "give UNIT=anm_name"; exit 1; }
	@test -f $(SYNTH_DIR)/$(UNIT)/$(pnr_top).v || { echo "no netlist: run synthesis of $(UNIT) first"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "router not found"; exit 1; }
	mkdir -p $(PNR_DIR)/$(UNIT)
	$(MAKE) -C $(PNR_DIR)/$(UNIT) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(abspath syn/config.mk) \
		WORK_HOME=$(abspath $(PNR_DIR)/$(UNIT)) \
		DESIGN_NAME=$(pnr_top) \
		DESIGN_NICKNAME=$(UNIT) \
		SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/$(UNIT)/$(pnr_top).v) \
		OPENROAD_EXE=$(PNR_EXE) \
		$(PNR_STAGE)
