# Layout and equivalence of every unit, included by the Makefile after synth.mk
#
# Each unit runs in $(PNR_DIR)/<unit>/: gatesyn into synth/ with its stages,
# the stock OpenROAD-flow-scripts on laypnr into flow/, and eqcheck of the
# routed netlist against gatesyn's reference in eq/. eqcheck refuses inputs
# in its working folder and paths through links, so its inputs lie in eq/in/.

EQCHECK ?= eqcheck
# Largest first, so that the long runs start early
PNR_UNITS ?= anm_winsum anm_decide anm_os anm_rowbuf anm_cmap anm_regs anm_axi_rd anm_peak \
             anm_axi_wr anm_gather anm_intf anm_dres anm_integ anm_ctl \
             $(PNR_ANGLE_UNITS)
# The angle block is laid out unit by unit too, from its own file list
PNR_ANGLE_UNITS ?= anm_angle_fft anm_angle_cal anm_angle_peak anm_angle_regs anm_angle_ctl
PNR_JOBS ?= 2
PNR_CORES ?= 3
PNR_EQ_WALL_S ?= 1800

# Units over 40,000 cells at full size are laid out smaller, from the same
# files. anm_os at MAX_TR=32 is about 393,000 cells after synthesis, at
# MAX_TR=4 about 186,000, since its Doppler sort and split do not scale with
# MAX_TR.
PNR_PARAMS_anm_os := MAX_TR=4

PNR_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CELL_LIBS = $(addprefix $(PNR_LIB_DIR)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
PNR_MACRO_LIBS = $(sort $(wildcard $(PNR_LIB_DIR)/fakeram7_*.lib $(PNR_LIB_DIR)/fakeregfile_*.lib))
pnr_sources = $(shell grep -v '^[+#-]' $(call synth_files,$(1)))

$(addprefix pnr-flow-,$(PNR_UNITS)) pnr pnr-angle: export TMPDIR := /tmp

.PHONY: pnr pnr-report pnr-unit $(addprefix pnr-flow-,$(PNR_UNITS))

# Two units at a time on three cores each. A unit that fails leaves the others
# running, and the report then fails on its missing or failed results. The
# release checks end with the full-size synthesis and the gate-level run.
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@command -v laypnr >/dev/null || { echo "laypnr not found"; exit 1; }
	@command -v $(EQCHECK) >/dev/null || { echo "$(EQCHECK) not found"; exit 1; }
	@start=$$(date +%s); flows=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-flow-,$(PNR_UNITS)) || flows=$$?; \
	echo "layout of $(words $(PNR_UNITS)) units: $$(( $$(date +%s) - start )) s wall"; \
	$(PYTHON) tools/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS)) && test $$flows -eq 0
	# The whole design synthesized afresh, then its netlist in the gate-level run
	$(MAKE) --no-print-directory synth
	$(MAKE) --no-print-directory synth-angle
	$(MAKE) --no-print-directory gate
	$(MAKE) --no-print-directory gate-angle

pnr-report:
	$(PYTHON) tools/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS))

# The angle block's units alone, then its synthesis
.PHONY: pnr-angle
pnr-angle:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@flows=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-flow-,$(PNR_ANGLE_UNITS)) || flows=$$?; \
	$(PYTHON) tools/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_ANGLE_UNITS)) && test $$flows -eq 0
	$(MAKE) --no-print-directory synth-angle
	$(MAKE) --no-print-directory gate-angle

# One unit: pnr-flow-anm_integ, or pnr-unit UNIT=anm_integ
pnr-unit: pnr-flow-$(UNIT)

pnr_unit_dir = $(PNR_DIR)/$*

$(addprefix pnr-flow-,$(PNR_UNITS)): pnr-flow-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(pnr_unit_dir) && mkdir -p $(pnr_unit_dir)/eq/in $(pnr_unit_dir)/synth
	echo "size $(or $(PNR_PARAMS_$*),full)" > $(pnr_unit_dir)/size.txt
	# Synthesis with the stages that guide eqcheck
	$(SYNTH) tools/synth.tcl top=$* files=$(call synth_files,$*) sdc=syn/anm_cfar.sdc \
		out=$(pnr_unit_dir)/synth stages=$(pnr_unit_dir)/eq/in/stages \
		threads=$(PNR_CORES) $(addprefix param=,$(PNR_PARAMS_$*)) \
		> $(pnr_unit_dir)/synth/synth.log 2>&1
	$(PYTHON) tools/synth_report.py --require-met --period $(SYNTH_PERIOD_PS) $(pnr_unit_dir)/synth
	$(SYNTH) ref --top $* $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)) \
		-I rtl --ignore-assertions $(addprefix -G ,$(PNR_PARAMS_$*)) \
		-o $(pnr_unit_dir)/eq/in/ref.v --findings $(pnr_unit_dir)/eq/in/ref.findings \
		$(call pnr_sources,$*) > $(pnr_unit_dir)/ref.log 2>&1
	# Layout at the WC and BC corners. The flow's Makefile is not safe under -j
	# or -k, so it runs serially, away from the jobserver of this make.
	MAKEFLAGS= $(MAKE) -j1 -C $(pnr_unit_dir) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(abspath syn/config.mk) \
		WORK_HOME=$(abspath $(pnr_unit_dir)/flow) \
		DESIGN_NAME=$* \
		DESIGN_NICKNAME=$* \
		SYNTH_NETLIST_FILES=$(abspath $(pnr_unit_dir)/synth/$*.v) \
		OPENROAD_EXE=$(shell command -v laypnr) \
		NUM_CORES=$(PNR_CORES) \
		finish > $(pnr_unit_dir)/flow.log 2>&1
	# Routed netlist against the RTL
	cp $(pnr_unit_dir)/flow/results/asap7/$*/base/6_final.v $(pnr_unit_dir)/eq/in/routed.v
	$(call pnr_eq_job,$*) > $(pnr_unit_dir)/eq/job.yaml
	cd $(pnr_unit_dir)/eq && { status=0; $(EQCHECK) --config job.yaml > eqcheck.out 2>&1 || status=$$?; \
		echo "exit $$status" > result; }; cat result; grep -q '^exit 0$$' result

# $(call pnr_eq_job,TOP): registers are matched by the stages, and resets are
# synchronous, so mode replace compares from power-up. Under golden_x: free the
# netlist must agree whatever value an x of the reference takes, which is the
# stricter choice for the few x constants that ref.findings lists.
pnr_eq_job = printf '%s\n' \
	"input_paths:" \
	"  - ['in/ref.v', 'in/ref.v.boxes']" \
	"  - ['in/routed.v', 'in/ref.v.boxes']" \
	"verilog_design1_top: '$(1)'" \
	"verilog_design2_top: '$(1)'" \
	"liberty_files:" \
	$(foreach lib,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS),"  - '$(lib)'") \
	"mode: replace" \
	"golden_x: free" \
	"coarse_cells: true" \
	"clock: ['clk']" \
	"hints: ['in/stages']" \
	"report_json: report.json" \
	"log_file: eqcheck.log" \
	"threads: $(PNR_CORES)" \
	"budget_wall_s: $(PNR_EQ_WALL_S)"
