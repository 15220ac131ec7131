# Layout and equivalence of every unit, included by the Makefile after synth.mk
#
# Each unit runs in $(PNR_DIR)/<unit>/: gatesyn into synth/ with its stages,
# the stock OpenROAD-flow-scripts on laypnr into flow/, and eqcheck of the
# routed netlist against gatesyn's reference in eq/. eqcheck refuses inputs
# in its working folder and paths through links, so its inputs lie in eq/in/.

EQCHECK ?= eqcheck
# Large units first, so that the long runs start early
PNR_UNITS ?= anm_winsum anm_decide anm_os anm_rowbuf anm_cmap anm_regs anm_axi_rd anm_peak \
             anm_axi_wr anm_gather anm_intf anm_dres anm_integ anm_ctl \
             $(PNR_ANGLE_UNITS)
# The angle block is laid out unit by unit too, from its own file list
PNR_ANGLE_UNITS ?= anm_angle_fft anm_angle_cal anm_angle_peak anm_angle_regs anm_angle_ctl \
                   anm_angle_axi_rd anm_angle_axi_wr
PNR_JOBS ?= 2
PNR_CORES ?= 3
PNR_EQ_WALL_S ?= 1800

# A unit can be laid out at other parameters through PNR_PARAMS_<unit>, from
# the same files. Every unit of make pnr is laid out at the size its block
# instantiates, because the assembled timing links the routed units.
PNR_PARAMS_anm_os :=

# The read and write masters of the angle block are the CFAR's modules with
# the sizes that rtl/anm_angle.v gives its instances. A unit folder that is
# not a module name names its module in PNR_MODULE_<unit>.
PNR_MODULE_anm_angle_axi_rd := anm_axi_rd
PNR_MODULE_anm_angle_axi_wr := anm_axi_wr
PNR_PARAMS_anm_angle_axi_rd = $(call pnr_instance_params,rtl/anm_angle.v,u_axi_rd)
PNR_PARAMS_anm_angle_axi_wr = $(call pnr_instance_params,rtl/anm_angle.v,u_axi_wr)
pnr_instance_params = $(shell $(PYTHON) tools/pnr_top.py params $(1) $(2) || echo FAILED)
pnr_module = $(or $(PNR_MODULE_$(1)),$(1))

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
	$(MAKE) --no-print-directory pnr-top-timing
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
	$(MAKE) --no-print-directory pnr-top-anm_angle
	$(MAKE) --no-print-directory synth-angle
	$(MAKE) --no-print-directory gate-angle

# One unit: pnr-flow-anm_integ, or pnr-unit UNIT=anm_integ
pnr-unit: pnr-flow-$(UNIT)

pnr_unit_dir = $(PNR_DIR)/$*

$(addprefix pnr-flow-,$(PNR_UNITS)): pnr-flow-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@case "$(PNR_PARAMS_$*)" in *FAILED*) echo "$*: no parameters from the RTL"; exit 1;; esac
	rm -rf $(pnr_unit_dir) && mkdir -p $(pnr_unit_dir)/eq/in $(pnr_unit_dir)/synth
	echo "size $(or $(PNR_PARAMS_$*),full)" > $(pnr_unit_dir)/size.txt
	# Synthesis with the stages that guide eqcheck
	$(SYNTH) tools/synth.tcl top=$(call pnr_module,$*) files=$(call synth_files,$*) sdc=syn/anm_cfar.sdc \
		out=$(pnr_unit_dir)/synth stages=$(pnr_unit_dir)/eq/in/stages \
		threads=$(PNR_CORES) $(addprefix param=,$(PNR_PARAMS_$*)) \
		> $(pnr_unit_dir)/synth/synth.log 2>&1
	$(PYTHON) tools/synth_report.py --require-met --period $(SYNTH_PERIOD_PS) $(pnr_unit_dir)/synth
	$(SYNTH) ref --top $(call pnr_module,$*) $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)) \
		-I rtl --ignore-assertions $(addprefix -G ,$(PNR_PARAMS_$*)) \
		-o $(pnr_unit_dir)/eq/in/ref.v --findings $(pnr_unit_dir)/eq/in/ref.findings \
		$(call pnr_sources,$*) > $(pnr_unit_dir)/ref.log 2>&1
	# Layout at the WC and BC corners. The flow's Makefile is not safe under -j
	# or -k, so it runs serially, away from the jobserver of this make.
	MAKEFLAGS= $(MAKE) -j1 -C $(pnr_unit_dir) -f $(FLOW_HOME)/Makefile \
		DESIGN_CONFIG=$(abspath syn/config.mk) \
		WORK_HOME=$(abspath $(pnr_unit_dir)/flow) \
		DESIGN_NAME=$(call pnr_module,$*) \
		DESIGN_NICKNAME=$* \
		SYNTH_NETLIST_FILES=$(abspath $(pnr_unit_dir)/synth/$(call pnr_module,$*).v) \
		OPENROAD_EXE=$(shell command -v laypnr) \
		NUM_CORES=$(PNR_CORES) \
		finish > $(pnr_unit_dir)/flow.log 2>&1
	# Routed netlist against the RTL
	cp $(pnr_unit_dir)/flow/results/asap7/$*/base/6_final.v $(pnr_unit_dir)/eq/in/routed.v
	$(call pnr_eq_job,$(call pnr_module,$*)) > $(pnr_unit_dir)/eq/job.yaml
	cd $(pnr_unit_dir)/eq && { status=0; $(EQCHECK) --config job.yaml > eqcheck.out 2>&1 || status=$$?; \
		echo "exit $$status" > result; }; cat result; grep -q '^exit 0$$' result

# Timing of each assembled block
#
# The glue of the block is synthesized with every unit a black box, linked
# with the routed netlists of its units and timed in laypnr on their
# parasitics (syn/top_timing.tcl), once for each corner of the unit layouts,
# with the libraries and constraints that they read from syn/config.mk. The
# top-level wires have no layout, so every path through a unit boundary must
# keep TOP_WIRE_PS of setup slack for them.
TOP_WIRE_PS ?= 400
PNR_TOP_DIR = $(PNR_DIR)/top
PNR_BLOCKS := anm_cfar anm_angle
PNR_BLOCK_UNITS_anm_cfar = $(filter-out $(PNR_ANGLE_UNITS),$(PNR_UNITS))
PNR_BLOCK_UNITS_anm_angle = $(PNR_ANGLE_UNITS)
pnr_top_dir = $(PNR_TOP_DIR)/$*
pnr_flow_vars = MAKEFLAGS= $(MAKE) -s -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	DESIGN_NAME=$* SYNTH_NETLIST_FILES=$(abspath $(pnr_top_dir)/glue.v)

.PHONY: pnr-top-timing $(addprefix pnr-top-,$(PNR_BLOCKS))

$(addprefix pnr-top-,$(PNR_BLOCKS)): export TMPDIR := /tmp

pnr-top-timing:
	@status=0; for block in $(PNR_BLOCKS); do \
		$(MAKE) --no-print-directory pnr-top-$$block || status=1; done; exit $$status

$(addprefix pnr-top-,$(PNR_BLOCKS)): pnr-top-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(pnr_top_dir) && mkdir -p $(pnr_top_dir)/glue
	# The glue, with the units as black boxes of their module names
	$(SYNTH) tools/synth.tcl top=$* files=$(call synth_files,$*) sdc=syn/anm_cfar.sdc \
		out=$(pnr_top_dir)/glue threads=$(PNR_CORES) \
		$(foreach unit,$(PNR_BLOCK_UNITS_$*),blackbox=$(call pnr_module,$(unit))) \
		> $(pnr_top_dir)/glue/synth.log 2>&1
	$(PYTHON) tools/pnr_top.py glue --netlist $(pnr_top_dir)/glue/$*.v --out $(pnr_top_dir)/glue.v \
		$(foreach unit,$(PNR_BLOCK_UNITS_$*),--unit $(call pnr_module,$(unit))=$(PNR_DIR)/$(unit))
	# Each corner with the libraries and constraints of the unit layouts
	@corners=$$($(pnr_flow_vars) print-CORNERS | sed -n 's/^CORNERS: //p'); \
	sdc=$$($(pnr_flow_vars) print-SDC_FILE | sed -n 's/^SDC_FILE: //p'); \
	test -n "$$corners" -a -n "$$sdc" || { echo "the flow names no corners or constraints"; exit 1; }; \
	for corner in $$corners; do \
		libs=$$($(pnr_flow_vars) print-$${corner}_LIB_FILES | sed -n "s/^$${corner}_LIB_FILES: //p"); \
		test -n "$$libs" || { echo "the flow gives no libraries for $$corner"; exit 1; }; \
		echo "timing $* at $$corner, log in $(pnr_top_dir)/timing_$$corner.log"; \
		start=$$(date +%s); status=0; \
		CORNER=$$corner LIB_FILES="$$libs" SDC_FILE="$$sdc" DESIGN_NAME=$* REPORTS_DIR=$(abspath $(pnr_top_dir)) \
		ANM_TOP_NETLIST=$(abspath $(pnr_top_dir)/glue.v) \
		ANM_TOP_UNITS="$(foreach unit,$(PNR_BLOCK_UNITS_$*),$(call pnr_module,$(unit))=$(abspath $(PNR_DIR)/$(unit)/flow/results/asap7/$(unit)/base))" \
		laypnr -exit -no_init -threads $(PNR_CORES) syn/top_timing.tcl > $(pnr_top_dir)/timing_$$corner.log 2>&1 || status=$$?; \
		echo "corner $$corner exit $$status wall $$(( $$(date +%s) - start ))" >> $(pnr_top_dir)/result; \
	done
	$(PYTHON) tools/pnr_top.py report --units $(words $(PNR_BLOCK_UNITS_$*)) --wire $(TOP_WIRE_PS) $(pnr_top_dir)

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
