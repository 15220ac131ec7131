# Gate-level simulation of the synthesized top, included by the Makefile
# after synth.mk

# full: make synth's netlist, small: make synth-small's
GATE_SIZE ?= full
GATE_CASE ?= ca_one_look
GATE_SEED ?= 1
GATE_TIMEOUT ?= 3600
GATE_THREADS ?= 3

GATE_TB_F := dv/tb/tb_gate.f
GATE_CASE_DIR := dv/tests/cases
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v

ifeq ($(GATE_SIZE),full)
GATE_NAME := anm_cfar
GATE_SYNTH := synth
GATE_DEFINES :=
else ifeq ($(GATE_SIZE),small)
GATE_NAME := anm_cfar_small
GATE_SYNTH := synth-small
GATE_DEFINES := $(addprefix +define+TB_,$(SYNTH_SMALL_PARAMS))
else
$(error GATE_SIZE must be full or small)
endif

GATE_NETLIST = $(SYNTH_DIR)/$(GATE_NAME)/anm_cfar.v
GATE_OUT = $(BUILD_DIR)/gate/$(GATE_NAME)/$(GATE_CASE)

# Four-state from unknown (X) registers and RAMs, with the cells' specify
# blocks off, so the netlist runs with zero delays like the RTL
gate_sim = $(SIM) sim -f $(GATE_TB_F) $(GATE_CELLS) $(GATE_NETLIST) \
	--top tb_anm_cfar --seed $(GATE_SEED) --threads $(GATE_THREADS) --build-threads $(GATE_THREADS) \
	-nospecify +define+TB_NETLIST $(GATE_DEFINES) +case=$(GATE_OUT)/case

.PHONY: gate

gate:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for file in $(GATE_CELLS); do test -f $$file || { echo "cell model $$file not found"; exit 1; }; done
	@test "$(words $(GATE_CELLS))" -gt 1 || { echo "no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@test -f $(GATE_NETLIST) || $(MAKE) --no-print-directory $(GATE_SYNTH)
	@test -f $(GATE_NETLIST) || { echo "netlist $(GATE_NETLIST) not found"; exit 1; }
	@rm -rf $(GATE_OUT)
	@mkdir -p $(GATE_OUT)/case
	$(PYTHON) dv/model/gen_case.py $(GATE_CASE_DIR)/$(GATE_CASE).json $(GATE_OUT)/case > $(GATE_OUT)/gen.log 2>&1 \
		|| { cat $(GATE_OUT)/gen.log; exit 1; }
	@echo "gate $(GATE_NAME) $(GATE_CASE): running, log in $(GATE_OUT)/sim.log"
	@start=$$(date +%s); status=0; \
	timeout -k 60 $(GATE_TIMEOUT) $(gate_sim) > $(GATE_OUT)/sim.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	echo $$seconds > $(GATE_OUT)/wall_seconds; \
	if [ $$status -eq 0 ]; then echo pass > $(GATE_OUT)/result; \
	elif [ $$status -eq 124 ]; then echo "time-out after $(GATE_TIMEOUT) s" > $(GATE_OUT)/result; \
	else echo "fail (exit $$status)" > $(GATE_OUT)/result; fi; \
	echo "gate $(GATE_NAME) $(GATE_CASE): $$(cat $(GATE_OUT)/result), wall time $$seconds s"
	@$(PYTHON) dv/scripts/summarize.py --runs $(dir $(GATE_OUT)) $(GATE_CASE)
	@grep -q "^reset checks: " $(GATE_OUT)/sim.log || { echo "sim.log has no reset check line"; exit 1; }

# One angle block case on its synthesized netlist (make synth-angle), from
# unknown state with the same reset checks
GATE_ANGLE_CASE ?= grid_32x2
GATE_ANGLE_TB_F := dv/tb/angle_gate.f
GATE_ANGLE_NETLIST = $(SYNTH_DIR)/anm_angle/anm_angle.v
GATE_ANGLE_OUT = $(BUILD_DIR)/gate/anm_angle/$(GATE_ANGLE_CASE)

gate_angle_sim = $(SIM) sim -f $(GATE_ANGLE_TB_F) $(GATE_CELLS) $(GATE_ANGLE_NETLIST) \
	--top tb_anm_angle --seed $(GATE_SEED) --threads $(GATE_THREADS) --build-threads $(GATE_THREADS) \
	-nospecify +case=$(GATE_ANGLE_OUT)/case

.PHONY: gate-angle

gate-angle:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@for file in $(GATE_CELLS); do test -f $$file || { echo "cell model $$file not found"; exit 1; }; done
	@test "$(words $(GATE_CELLS))" -gt 1 || { echo "no cell models in $(GATE_CELL_DIR)"; exit 1; }
	@test -f $(GATE_ANGLE_NETLIST) || $(MAKE) --no-print-directory synth-angle
	@test -f $(GATE_ANGLE_NETLIST) || { echo "netlist $(GATE_ANGLE_NETLIST) not found"; exit 1; }
	@rm -rf $(GATE_ANGLE_OUT)
	@mkdir -p $(GATE_ANGLE_OUT)/case
	$(PYTHON) dv/model/gen_angle_case.py dv/tests/cases/angle/$(GATE_ANGLE_CASE).json $(GATE_ANGLE_OUT)/case \
		> $(GATE_ANGLE_OUT)/gen.log 2>&1 || { cat $(GATE_ANGLE_OUT)/gen.log; exit 1; }
	@echo "gate anm_angle $(GATE_ANGLE_CASE): running, log in $(GATE_ANGLE_OUT)/sim.log"
	@start=$$(date +%s); status=0; \
	timeout -k 60 $(GATE_TIMEOUT) $(gate_angle_sim) > $(GATE_ANGLE_OUT)/sim.log 2>&1 || status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	echo $$seconds > $(GATE_ANGLE_OUT)/wall_seconds; \
	if [ $$status -eq 0 ]; then echo pass > $(GATE_ANGLE_OUT)/result; \
	elif [ $$status -eq 124 ]; then echo "time-out after $(GATE_TIMEOUT) s" > $(GATE_ANGLE_OUT)/result; \
	else echo "fail (exit $$status)" > $(GATE_ANGLE_OUT)/result; fi; \
	echo "gate anm_angle $(GATE_ANGLE_CASE): $$(cat $(GATE_ANGLE_OUT)/result), wall time $$seconds s"
	@$(PYTHON) dv/scripts/summarize.py --runs $(dir $(GATE_ANGLE_OUT)) $(GATE_ANGLE_CASE)
	@grep -q "^reset checks: " $(GATE_ANGLE_OUT)/sim.log || { echo "sim.log has no reset check line"; exit 1; }
